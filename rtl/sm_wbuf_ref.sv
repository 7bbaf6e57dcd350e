// Slot reference counts: one read-modify-write pipeline with forwarding.
module sm_wbuf_ref
  import sm_pkg::*;
#(
    localparam int COUNT_W = SLOT_W + 1,  // residency, fill and up to NUM_SLOTS readers
    localparam int DELTA_W = 3
) (
    input logic clk,
    input logic rst_n,

    // initial sweep writes zero
    input logic              init_valid,
    input logic [SLOT_W-1:0] init_slot,

    // count update, taken every cycle
    input logic                      update_valid,
    input logic        [ SLOT_W-1:0] update_slot,
    input logic signed [DELTA_W-1:0] update_delta,

    // slot whose count reached zero
    output logic              free_valid,
    output logic [SLOT_W-1:0] free_slot,

    output logic busy,
    output logic underflow,  // for the checker
    output logic overflow
);

  // PIPELINE REGISTERS
  logic                      modify_valid_q;
  logic        [ SLOT_W-1:0] modify_slot_q;
  logic signed [DELTA_W-1:0] modify_delta_q;
  logic                      modify_forward_q;
  logic        [COUNT_W-1:0] written_count_q;
  logic        [COUNT_W-1:0] ram_count;
  logic        [COUNT_W-1:0] old_count;
  logic        [COUNT_W-1:0] new_count;
  logic                      same_slot;

  // READ
  // The update one stage ahead writes at the same edge as this read, so a
  // match on its slot selects the written value one cycle later.
  assign same_slot = modify_valid_q && (update_slot == modify_slot_q);

  sm_ram_1r1w #(
      .DEPTH(NUM_SLOTS),
      .WIDTH(COUNT_W)
  ) u_count_ram (
      .clk    (clk),
      .rd_en  (update_valid),
      .rd_addr(update_slot),
      .rd_data(ram_count),
      .wr_en  (init_valid || modify_valid_q),
      .wr_addr(init_valid ? init_slot : modify_slot_q),
      .wr_data(init_valid ? '0 : new_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      modify_valid_q   <= 1'b0;
      modify_forward_q <= 1'b0;
    end else begin
      modify_valid_q   <= update_valid;
      modify_forward_q <= same_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (update_valid) begin
      modify_slot_q  <= update_slot;
      modify_delta_q <= update_delta;
    end
    if (modify_valid_q) begin
      written_count_q <= new_count;
    end
  end

  // MODIFY AND WRITE
  assign old_count = modify_forward_q ? written_count_q : ram_count;
  assign new_count = old_count + COUNT_W'(modify_delta_q);

  assign underflow = modify_valid_q && (modify_delta_q < 0) && (old_count == '0);
  assign overflow  = modify_valid_q && (modify_delta_q > 0) && (new_count < old_count);

  // FREED SLOTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid <= 1'b0;
    end else begin
      free_valid <= modify_valid_q && (modify_delta_q == -1) && (old_count == COUNT_W'(1));
    end
  end

  always_ff @(posedge clk) begin
    if (modify_valid_q) begin
      free_slot <= modify_slot_q;
    end
  end

  assign busy = modify_valid_q || free_valid;

endmodule
