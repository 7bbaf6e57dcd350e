/* Saltmarsh-OCSSD register map for host software. */
#ifndef SM_REGS_H
#define SM_REGS_H

/* NVMe controller registers */
#define SM_REG_CAP               0x0000u
#define SM_REG_VS                0x0008u
#define SM_REG_INTMS             0x000Cu
#define SM_REG_INTMC             0x0010u
#define SM_REG_CC                0x0014u
#define SM_REG_CSTS              0x001Cu
#define SM_REG_AQA               0x0024u
#define SM_REG_ASQ               0x0028u
#define SM_REG_ACQ               0x0030u

/* CAP fields */
#define SM_CAP_MQES(cap)         ((unsigned)((cap) & 0xFFFFu))
#define SM_CAP_CQR               (1ull << 16)
#define SM_CAP_AMS_WRR           (1ull << 17)
#define SM_CAP_TO(cap)           ((unsigned)(((cap) >> 24) & 0xFFu))
#define SM_CAP_DSTRD(cap)        ((unsigned)(((cap) >> 32) & 0xFu))

/* CC fields */
#define SM_CC_EN                 (1u << 0)
#define SM_CC_CSS_SHIFT          4
#define SM_CC_MPS_SHIFT          7
#define SM_CC_AMS_SHIFT          11
#define SM_CC_AMS_RR             (0u << SM_CC_AMS_SHIFT)
#define SM_CC_AMS_WRR            (1u << SM_CC_AMS_SHIFT)
#define SM_CC_SHN_SHIFT          14
#define SM_CC_SHN_NORMAL         (1u << SM_CC_SHN_SHIFT)
#define SM_CC_SHN_ABRUPT         (2u << SM_CC_SHN_SHIFT)
#define SM_CC_IOSQES_SHIFT       16
#define SM_CC_IOCQES_SHIFT       20

/* CSTS fields */
#define SM_CSTS_RDY              (1u << 0)
#define SM_CSTS_CFS              (1u << 1)
#define SM_CSTS_SHST_MASK        (3u << 2)
#define SM_CSTS_SHST_BUSY        (1u << 2)
#define SM_CSTS_SHST_DONE        (2u << 2)

/* AQA fields, zero based sizes */
#define SM_AQA(asqs, acqs)       (((unsigned)(asqs) & 0xFFFu) | (((unsigned)(acqs) & 0xFFFu) << 16))

/* Doorbells, stride 4 */
#define SM_REG_SQ_TAIL(qid)      (0x1000u + 8u * (unsigned)(qid))
#define SM_REG_CQ_HEAD(qid)      (0x1004u + 8u * (unsigned)(qid))

/* MSI-X table and pending bits */
#define SM_REG_MSIX_ADDR_LO(v)   (0x2000u + 16u * (unsigned)(v))
#define SM_REG_MSIX_ADDR_HI(v)   (0x2004u + 16u * (unsigned)(v))
#define SM_REG_MSIX_DATA(v)      (0x2008u + 16u * (unsigned)(v))
#define SM_REG_MSIX_CTRL(v)      (0x200Cu + 16u * (unsigned)(v))
#define SM_MSIX_CTRL_MASK        (1u << 0)
#define SM_REG_MSIX_PBA(word)    (0x3000u + 4u * (unsigned)(word))

/* Vendor registers */
#define SM_REG_READ_GUARD        0x4000u
#define SM_REG_POLL_DELAY_READ   0x4004u
#define SM_REG_POLL_DELAY_PROG   0x4008u
#define SM_REG_POLL_DELAY_ERASE  0x400Cu
#define SM_REG_POLL_INTERVAL     0x4010u
#define SM_REG_TIMEOUT_READ      0x4014u
#define SM_REG_TIMEOUT_PROG      0x4018u
#define SM_REG_TIMEOUT_ERASE     0x401Cu
#define SM_REG_ERASED_LIMIT      0x4020u
#define SM_REG_RETRY_LEVELS      0x4024u
#define SM_REG_DRAIN_LIMIT       0x4028u
#define SM_REG_RETRY_OFFSET(k)   (0x4040u + 4u * (unsigned)(k))
#define SM_REG_CHAN_BUSY(c)      (0x4100u + 4u * (unsigned)(c))
#define SM_REG_PAIRED_PROGRAMS   0x4180u
#define SM_REG_PAIRED_ERASES     0x4184u

/* Opcodes */
#define SM_ADM_DELETE_SQ         0x00u
#define SM_ADM_CREATE_SQ         0x01u
#define SM_ADM_GET_LOG_PAGE      0x02u
#define SM_ADM_DELETE_CQ         0x04u
#define SM_ADM_CREATE_CQ         0x05u
#define SM_ADM_IDENTIFY          0x06u
#define SM_ADM_SET_FEATURES      0x09u
#define SM_ADM_GET_FEATURES      0x0Au
#define SM_ADM_GEOMETRY          0xE2u
#define SM_IO_CHUNK_RESET        0x90u
#define SM_IO_VECTOR_WRITE       0x91u
#define SM_IO_VECTOR_READ        0x92u
#define SM_IO_VECTOR_COPY        0x93u
#define SM_LOG_CHUNK_INFO        0xCAu

/* Status, SCT in [10:8] and SC in [7:0] as in CQE DW3 [27:17] */
#define SM_ST_SUCCESS            0x000u
#define SM_ST_INVALID_OPCODE     0x001u
#define SM_ST_INVALID_FIELD      0x002u
#define SM_ST_DATA_XFER_ERROR    0x004u
#define SM_ST_ABORT_SQ_DELETED   0x008u
#define SM_ST_INVALID_NS         0x00Bu
#define SM_ST_LBA_OUT_OF_RANGE   0x080u
#define SM_ST_CQ_INVALID         0x100u
#define SM_ST_QID_INVALID        0x101u
#define SM_ST_QSIZE_INVALID      0x102u
#define SM_ST_INVALID_VECTOR     0x108u
#define SM_ST_INVALID_QDELETE    0x10Cu
#define SM_ST_WRITE_FAULT        0x280u
#define SM_ST_UNRECOVERED_READ   0x281u
#define SM_ST_OFFLINE_CHUNK      0x2C0u
#define SM_ST_INVALID_RESET      0x2C1u
#define SM_ST_WRITE_NEXT_UNIT    0x2F0u
#define SM_ST_TOO_MANY_OPEN      0x2F1u
#define SM_ST_UNWRITTEN          0x2F2u
#define SM_CQE_STATUS(dw3)       (((dw3) >> 17) & 0x7FFu)

/* Chunk descriptor states */
#define SM_CHUNK_FREE            0x01u
#define SM_CHUNK_CLOSED          0x02u
#define SM_CHUNK_OPEN            0x04u
#define SM_CHUNK_OFFLINE         0x08u

#endif
