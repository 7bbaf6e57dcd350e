// Identify and geometry pages, one 16-byte beat at a time.
module sm_admin_page
  import sm_pkg::*;
(
    input  logic [            1:0] page,       // sm_admin_page_e of sm_admin
    input  logic [            7:0] beat,
    input  logic                   ns_listed,  // active namespace list holds namespace 1
    output logic [HOST_DATA_W-1:0] data
);

  localparam logic [1:0] PAGE_CONTROLLER = 2'd0;
  localparam logic [1:0] PAGE_NAMESPACE = 2'd1;
  localparam logic [1:0] PAGE_NS_LIST = 2'd2;
  localparam logic [1:0] PAGE_GEOMETRY = 2'd3;

  // IDENTIFY CONTROLLER
  localparam int SERIAL_LEN = 6;
  localparam int MODEL_LEN = 15;
  localparam int REVISION_LEN = 3;
  localparam int TEXT_W = 8 * MODEL_LEN;
  localparam logic [8*SERIAL_LEN-1:0] SERIAL = "SM0001";
  localparam logic [8*MODEL_LEN-1:0] MODEL = "Saltmarsh-OCSSD";
  localparam logic [8*REVISION_LEN-1:0] REVISION = "1.0";
  localparam logic [15:0] VENDOR_ID = 16'h1D1D;
  localparam logic [31:0] NVME_VER = 32'h0001_0400;
  localparam logic [7:0] MDTS = 8'd6;  // 256 KiB
  localparam logic [7:0] ABORT_LIMIT = 8'd0;  // zero based
  localparam logic [7:0] AER_LIMIT = 8'd3;
  localparam logic [7:0] LOG_ATTR = 8'h04;  // extended data for Get Log Page
  localparam logic [7:0] ERROR_ENTRIES = 8'(ERROR_LOG_ENTRIES - 1);
  localparam logic [7:0] SQ_SIZES = 8'h66;
  localparam logic [7:0] CQ_SIZES = 8'h44;

  // IDENTIFY NAMESPACE
  localparam logic [63:0] NS_SECTORS = 64'(1) << LBA_W;  // every LBA the packed format can name
  localparam logic [31:0] LBA_FORMAT = 32'h000C_0000;  // 4 KiB data, no metadata

  // GEOMETRY
  localparam logic [7:0] GROUP_BITS = 8'(CH_W);
  localparam logic [7:0] PU_BITS = 8'(LUN_W);
  localparam logic [7:0] CHUNK_BITS = 8'(CHUNK_W);
  localparam logic [7:0] SECTOR_BITS = 8'(SECTOR_W);
  localparam logic [7:0] CHUNK_OFFSET = SECTOR_BITS;
  localparam logic [7:0] PU_OFFSET = CHUNK_OFFSET + CHUNK_BITS;
  localparam logic [7:0] GROUP_OFFSET = PU_OFFSET + PU_BITS;

  function automatic logic [7:0] text_byte(input logic [TEXT_W-1:0] text, input int length,
                                           input logic [11:0] index);
    logic [7:0] value;
    value = 8'h20;
    for (int k = 0; k < length; k++) begin
      if (index == 12'(k)) begin
        value = text[8*(length-1-k)+:8];
      end
    end
    return value;
  endfunction

  function automatic logic [7:0] controller_byte(input logic [11:0] position);
    if (position < 12'd4) begin
      return VENDOR_ID[8*position[0]+:8];  // VID, then SSVID
    end else if (position < 12'd24) begin
      return text_byte(TEXT_W'(SERIAL), SERIAL_LEN, position - 4);
    end else if (position < 12'd64) begin
      return text_byte(MODEL, MODEL_LEN, position - 12'd24);
    end else if (position < 12'd72) begin
      return text_byte(TEXT_W'(REVISION), REVISION_LEN, position - 12'd64);
    end
    case (position)
      12'd77:                         return MDTS;
      12'd80, 12'd81, 12'd82, 12'd83: return NVME_VER[8*position[1:0]+:8];
      12'd258:                        return ABORT_LIMIT;
      12'd259:                        return AER_LIMIT;
      12'd261:                        return LOG_ATTR;
      12'd262:                        return ERROR_ENTRIES;
      12'd512:                        return SQ_SIZES;
      12'd513:                        return CQ_SIZES;
      12'd516:                        return 8'd1;  // one namespace
      default:                        return 8'h00;
    endcase
  endfunction

  function automatic logic [7:0] namespace_byte(input logic [11:0] position);
    if (position < 12'd24) begin
      return NS_SECTORS[8*position[2:0]+:8];  // size, capacity and utilization
    end else if (position >= 12'd128 && position < 12'd132) begin
      return LBA_FORMAT[8*position[1:0]+:8];
    end
    return 8'h00;
  endfunction

  function automatic logic [7:0] geometry_byte(input logic [11:0] position);
    logic [31:0] word;
    case (position[11:2])
      10'd0:   word = 32'h0000_0001;  // major 1, minor 0
      10'd2:   word = {16'(DIES_PER_CHANNEL), 16'(NUM_CHANNELS)};
      10'd3:   word = 32'(CHUNKS_PER_PU);
      10'd4:   word = 32'(SECTORS_PER_CHUNK);
      10'd5:   word = 32'(SECTORS_PER_WL);  // minimum write
      10'd6:   word = 32'(2 * SECTORS_PER_WL);  // optimal write, both planes
      10'd7:   word = 32'(SECTOR_BYTES);
      10'd8:   word = {SECTOR_BITS, CHUNK_BITS, PU_BITS, GROUP_BITS};
      10'd9:   word = {8'h00, CHUNK_OFFSET, PU_OFFSET, GROUP_OFFSET};
      10'd10:  word = 32'(WINDOWS_PER_PU);
      10'd11:  word = 32'(NUM_WINDOWS);
      10'd12:  word = 32'(MAX_ENTRIES);
      default: word = 32'h0;
    endcase
    return word[8*position[1:0]+:8];
  endfunction

  always_comb begin
    data = '0;
    for (int i = 0; i < 16; i++) begin
      case (page)
        PAGE_CONTROLLER: data[8*i+:8] = controller_byte({beat, 4'(i)});
        PAGE_NAMESPACE:  data[8*i+:8] = namespace_byte({beat, 4'(i)});
        PAGE_NS_LIST:    data[8*i+:8] = (beat == '0 && i == 0 && ns_listed) ? 8'd1 : 8'd0;
        PAGE_GEOMETRY:   data[8*i+:8] = geometry_byte({beat, 4'(i)});
        default:         data[8*i+:8] = 8'h00;
      endcase
    end
  end

endmodule
