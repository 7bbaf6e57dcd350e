// Window pool of the chunk table: free windows and the windows held by each unit.
module sm_chunk_pool
  import sm_pkg::*;
#(
    parameter int NUM_PU = 32,
    parameter int PU_W   = 5
) (
    input logic clk,
    input logic rst_n,

    input  logic [ PU_W-1:0] query_pu,
    output logic             query_can_alloc,
    output logic [WIN_W-1:0] free_window,

    input logic            alloc_valid,  // takes free_window
    input logic [PU_W-1:0] alloc_pu,

    input logic             release_valid,
    input logic [ PU_W-1:0] release_pu,
    input logic [WIN_W-1:0] release_window
);

  localparam int SET_W = $clog2(WINDOWS_PER_PU);
  localparam int FILL_W = $clog2(NUM_WINDOWS + 1);

  // FREE LIST
  logic [FILL_W-1:0] fill_q;  // windows pushed since reset
  logic filling;
  logic free_in_valid;
  logic release_known;
  logic [WIN_W-1:0] free_in_data;
  logic free_out_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic free_in_ready;  // never full: each window is pushed once per use
  logic [$clog2(NUM_WINDOWS+1)-1:0] free_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // A release only counts for a window that the unit holds, so a window can
  // never enter the free list twice.
  assign filling       = (fill_q != FILL_W'(NUM_WINDOWS));
  assign free_in_valid = filling || (release_valid && release_known);
  assign free_in_data  = filling ? WIN_W'(fill_q) : release_window;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (filling) begin
      fill_q <= fill_q + 1'b1;
    end
  end

  sm_fifo #(
      .WIDTH(WIN_W),
      .DEPTH(NUM_WINDOWS)
  ) u_free (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (free_in_valid),
      .in_ready (free_in_ready),
      .in_data  (free_in_data),
      .out_valid(free_out_valid),
      .out_ready(alloc_valid),
      .out_data (free_window),
      .count    (free_count)
  );

  // WINDOWS OF EACH UNIT
  logic [        NUM_PU-1:0][WINDOWS_PER_PU-1:0]            set_valid_q;
  logic [        NUM_PU-1:0][WINDOWS_PER_PU-1:0][WIN_W-1:0] set_window_q;
  logic [         SET_W-1:0]                                alloc_entry;
  logic [WINDOWS_PER_PU-1:0]                                release_match;

  assign query_can_alloc = !filling && free_out_valid && !(&set_valid_q[query_pu]);

  always_comb begin
    alloc_entry = '0;
    for (int i = WINDOWS_PER_PU - 1; i >= 0; i--) begin
      if (!set_valid_q[alloc_pu][i]) begin
        alloc_entry = SET_W'(i);
      end
    end
  end

  always_comb begin
    for (int i = 0; i < WINDOWS_PER_PU; i++) begin
      release_match[i] = set_valid_q[release_pu][i] && (set_window_q[release_pu][i] == release_window);
    end
  end

  assign release_known = (release_match != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_valid_q <= '0;
    end else begin
      if (alloc_valid) begin
        set_valid_q[alloc_pu][alloc_entry] <= 1'b1;
      end
      if (release_valid) begin
        set_valid_q[release_pu] <= set_valid_q[release_pu] & ~release_match;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      set_window_q[alloc_pu][alloc_entry] <= free_window;
    end
  end

endmodule
