// Entry walk: reads each admitted entry's LBA, finds write runs and issues the checks.
module sm_vector_walk
  import sm_pkg::*;
  import sm_vector_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic cancel,

    // ADMITTED COMMANDS
    input  logic                        adm_valid,
    output logic                        adm_ready,
    input  logic         [   TAG_W-1:0] adm_tag,
    input  sm_cmd_kind_e                adm_kind,
    input  logic         [ ENTRY_W-1:0] adm_last,
    input  logic         [STATUS_W-1:0] adm_status,
    input  logic                        adm_reserved,

    // LIST STORE
    output logic                   quad_rd_en,
    output logic [QUAD_ADDR_W-1:0] quad_rd_addr,
    output logic                   lba_rd_en,
    output logic [LIST_ADDR_W-1:0] lba_rd_addr,
    input  logic [ LBA_WORD_W-1:0] lba_rd_data,
    output logic                   run_rd_en,
    output logic [ RUN_ADDR_W-1:0] run_rd_addr,
    input  logic [MAX_ENTRIES-1:0] run_rd_data,

    // CHECKS
    output logic                         vector_chunk_chk_valid,
    output sm_check_req_t                vector_chunk_chk,
    input  logic                         chunk_vector_chk_ready,
    output logic                         entry_valid,
    output sm_vec_entry_t                entry,
    output logic          [SECTOR_W-1:0] entry_sector,
    input  logic                         entry_ready
);

  localparam int RUN_W = 7;

  // COMMAND BEING WALKED
  logic                           c_valid_q;
  logic                           c_loaded_q;
  logic         [      TAG_W-1:0] c_tag_q;
  sm_cmd_kind_e                   c_kind_q;
  logic         [    ENTRY_W-1:0] c_last_q;
  logic         [   STATUS_W-1:0] c_status_q;
  logic                           c_reserved_q;
  logic         [    ENTRY_W-1:0] c_entry_q;
  logic                           c_dest_q;  // copy destination of the entry
  logic                           c_copy;
  logic                           c_entry_end;  // the entry's last item
  logic         [MAX_ENTRIES-1:0] c_runs_q;  // bit i: entry i continues the run of entry i-1
  logic                           issue;
  logic                           issue_last;
  logic                           w1_valid_q;
  logic                           w1_advance;

  // A copy entry issues its source and then its destination.
  assign c_copy      = (c_kind_q == CMD_COPY);
  assign c_entry_end = !c_copy || c_dest_q;
  assign issue       = c_valid_q && c_loaded_q && (!w1_valid_q || w1_advance);
  assign issue_last  = issue && c_entry_end && (c_entry_q == c_last_q);
  assign adm_ready   = !c_valid_q || issue_last;

  // run bits matter only for writes, and only up to the last entry
  logic [MAX_ENTRIES-1:0] run_mask;

  always_comb begin
    run_mask = '0;
    for (int i = 1; i < MAX_ENTRIES; i++) begin
      run_mask[i] = (ENTRY_W'(i) <= c_last_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid_q  <= 1'b0;
      c_loaded_q <= 1'b0;
    end else begin
      if (adm_valid && adm_ready) begin
        c_valid_q  <= 1'b1;
        c_loaded_q <= 1'b0;
      end else begin
        if (issue_last) begin
          c_valid_q <= 1'b0;
        end
        if (c_valid_q) begin
          c_loaded_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (adm_valid && adm_ready) begin
      c_tag_q      <= adm_tag;
      c_kind_q     <= adm_kind;
      c_last_q     <= adm_last;
      c_status_q   <= adm_status;
      c_reserved_q <= adm_reserved;
      c_entry_q    <= '0;
      c_dest_q     <= 1'b0;
    end else begin
      if (c_valid_q && !c_loaded_q) begin
        c_runs_q <= (((c_kind_q == CMD_WRITE) || c_copy) && (c_status_q == ST_SUCCESS)) ? (run_rd_data & run_mask)
                                                                                          : '0;
      end
      if (issue) begin
        c_dest_q <= c_copy && !c_dest_q;
      end
      if (issue && c_entry_end) begin
        c_entry_q <= c_entry_q + 1'b1;
        c_runs_q  <= c_runs_q >> 1;
      end
    end
  end

  // a copy's runs are those of its destination list
  assign run_rd_en   = adm_valid && adm_ready;
  assign run_rd_addr = {(adm_kind == CMD_COPY), adm_tag};
  assign lba_rd_en   = issue && (c_status_q == ST_SUCCESS);
  assign lba_rd_addr = {c_dest_q, c_tag_q, c_entry_q};

  // The quad of the next entry is read once, from registers alone, as soon
  // as the entry is next. The read thus stays off the paths from the check
  // port's ready, and in a cycle without a stall it is the issue cycle.
  logic quad_read_q;  // the next entry's quad has been read

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quad_read_q <= 1'b0;
    end else if ((adm_valid && adm_ready) || issue) begin
      quad_read_q <= 1'b0;
    end else if (quad_rd_en) begin
      quad_read_q <= 1'b1;
    end
  end

  assign quad_rd_en   = c_valid_q && c_loaded_q && (c_status_q == ST_SUCCESS) && (c_entry_q[1:0] == 2'd0)
                     && !quad_read_q;
  assign quad_rd_addr = {c_dest_q, c_tag_q, c_entry_q[ENTRY_W-1:2]};

  // W1: DECODE
  logic         [      TAG_W-1:0] w1_tag_q;
  sm_cmd_kind_e                   w1_kind_q;
  logic         [    ENTRY_W-1:0] w1_entry_q;
  logic                           w1_last_q;
  logic         [   STATUS_W-1:0] w1_status_q;
  logic                           w1_reserved_q;
  logic                           w1_follower_q;
  logic                           w1_dest_q;
  logic         [MAX_ENTRIES-2:0] w1_rest_q;  // run bits of the entries after this one

  always_ff @(posedge clk) begin
    if (issue) begin
      w1_tag_q      <= c_tag_q;
      w1_kind_q     <= c_kind_q;
      w1_entry_q    <= c_entry_q;
      w1_last_q     <= (c_entry_q == c_last_q) && c_entry_end;
      w1_status_q   <= c_status_q;
      w1_reserved_q <= c_reserved_q;
      w1_follower_q <= c_runs_q[0] && c_entry_end;
      w1_dest_q     <= c_dest_q;
      w1_rest_q     <= c_runs_q[MAX_ENTRIES-1:1];
    end
  end

  logic [LBA_WORD_W-1:0] w1_word;
  logic w1_bad;
  logic [SECTOR_W-1:0] w1_sector;
  logic [7:0] w1_quad;  // sector / 4
  /* verilator lint_off UNUSEDSIGNAL */
  logic [14:0] w1_quad_x171;  // the fraction bits below the word line are dropped
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WL_W-1:0] w1_wl;
  logic [1:0] w1_page;
  logic [RUN_W-1:0] w1_run_len;
  sm_vec_entry_t w1_entry;
  sm_check_req_t w1_check;

  assign w1_word = lba_rd_data;
  assign w1_bad = w1_word[LBA_W];
  assign w1_sector = w1_word[SECTOR_W-1:0];

  // Word line = floor(sector / 12) = floor(quad * 171 / 512), exact for the
  // 192 quads of a chunk.
  assign w1_quad = w1_sector[SECTOR_W-1:2];
  assign w1_quad_x171 = (15'(w1_quad) << 7) + (15'(w1_quad) << 5) + (15'(w1_quad) << 3)
                      + (15'(w1_quad) << 1) + 15'(w1_quad);
  assign w1_wl = w1_quad_x171[9+:WL_W];
  assign w1_page = w1_quad[1:0] - 2'(w1_wl[1:0] * 2'd3);

  // run length: this entry and the unbroken run bits after it
  function automatic logic [ENTRY_W-1:0] first_clear(input logic [MAX_ENTRIES-1:0] bits);
    logic [MAX_ENTRIES-1:0]              clear;
    logic [MAX_ENTRIES-1:0][ENTRY_W-1:0] index;
    clear = ~bits;
    index = '0;
    for (int level = 0; level < ENTRY_W; level++) begin
      for (int group = 0; group < (MAX_ENTRIES >> (level + 1)); group++) begin
        index[group]        = clear[2*group] ? index[2*group] : index[2*group+1];
        index[group][level] = !clear[2*group];
        clear[group]        = clear[2*group] || clear[2*group+1];
      end
    end
    return index[0];
  endfunction

  assign w1_run_len = RUN_W'(first_clear({1'b0, w1_rest_q})) + 1'b1;

  always_comb begin
    w1_entry          = '0;
    w1_entry.tag      = w1_tag_q;
    w1_entry.entry    = w1_entry_q;
    w1_entry.last     = w1_last_q;
    w1_entry.kind     = w1_kind_q;
    w1_entry.follower = w1_follower_q;
    w1_entry.status   = w1_status_q;
    w1_entry.die      = w1_word[LBA_W-1-:DIE_W];
    w1_entry.chunk    = w1_word[SECTOR_W+:CHUNK_W];
    w1_entry.wl       = w1_wl;
    w1_entry.page     = w1_page;
    w1_entry.slice    = w1_sector[1:0];
    w1_entry.dest     = w1_dest_q;
    w1_entry.credit   = w1_reserved_q && !w1_dest_q;
    w1_entry.slot     = w1_reserved_q && ((w1_kind_q == CMD_WRITE) || w1_dest_q);
    if (w1_status_q == ST_SUCCESS) begin
      if (w1_bad || ((w1_kind_q == CMD_RESET) && (w1_sector != '0))) begin
        w1_entry.status = ST_LBA_OUT_OF_RANGE;
      end else if (cancel && !w1_follower_q) begin
        // entries not yet checked when the controller is disabled fail; the
        // rest of a run follows its first entry, which has its reservation
        w1_entry.status = ST_ABORT_SQ_DELETED;
      end else begin
        w1_entry.check = !w1_follower_q;
      end
    end
  end

  always_comb begin
    w1_check         = '0;
    w1_check.chunk   = {w1_entry.die, w1_entry.chunk};
    w1_check.sector  = w1_sector;
    w1_check.tag     = w1_tag_q;
    w1_check.entry   = w1_entry_q;
    w1_check.run_len = w1_run_len;
    case (w1_kind_q)
      CMD_WRITE: w1_check.kind = CHK_WRITE;
      CMD_RESET: w1_check.kind = CHK_RESET;
      CMD_COPY:  w1_check.kind = w1_dest_q ? CHK_COPY_DST : CHK_READ;
      default:   w1_check.kind = CHK_READ;
    endcase
  end

  // W2: ISSUE
  logic          w2_valid_q;
  sm_vec_entry_t w2_entry_q;
  sm_check_req_t w2_check_q;
  logic          w2_fire;

  assign w2_fire    = w2_valid_q && entry_ready && (!w2_entry_q.check || chunk_vector_chk_ready);
  assign w1_advance = w1_valid_q && (!w2_valid_q || w2_fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w1_valid_q <= 1'b0;
      w2_valid_q <= 1'b0;
    end else begin
      if (issue) begin
        w1_valid_q <= 1'b1;
      end else if (w1_advance) begin
        w1_valid_q <= 1'b0;
      end
      if (w1_advance) begin
        w2_valid_q <= 1'b1;
      end else if (w2_fire) begin
        w2_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (w1_advance) begin
      w2_entry_q <= w1_entry;
      w2_check_q <= w1_check;
    end
  end

  assign vector_chunk_chk_valid = w2_valid_q && w2_entry_q.check && entry_ready;
  assign vector_chunk_chk       = w2_check_q;
  assign entry_valid            = w2_fire;
  assign entry                  = w2_entry_q;
  assign entry_sector           = w2_check_q.sector;

endmodule
