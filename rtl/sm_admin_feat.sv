// Set and Get Features: decode and the feature registers.
module sm_admin_feat
  import sm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,  // controller disabled, every feature to its default

    // COMMAND
    input  logic                is_set,
    input  logic                commit,  // apply the decoded Set
    input  logic [        31:0] cdw10,
    input  logic [        31:0] cdw11,
    output logic [STATUS_W-1:0] status,
    output logic [        31:0] dw0,

    // FEATURE VALUES
    output sm_arb_cfg_t                    arb,
    output sm_coal_cfg_t                   coal,
    output logic         [NUM_VECTORS-1:0] coal_off,
    output logic         [            7:0] event_enable
);

  localparam logic [7:0] FID_ARB = 8'h01;
  localparam logic [7:0] FID_QUEUES = 8'h07;
  localparam logic [7:0] FID_COAL = 8'h08;
  localparam logic [7:0] FID_VECTOR = 8'h09;
  localparam logic [7:0] FID_EVENT = 8'h0B;
  localparam logic [31:0] FEATURE_CHANGEABLE = 32'h4;
  localparam logic [31:0] QUEUE_COUNT = {16'(NUM_IO_QUEUES - 1), 16'(NUM_IO_QUEUES - 1)};
  localparam logic [2:0] SEL_CURRENT = 3'd0;
  localparam logic [2:0] SEL_CAPABILITIES = 3'd3;

  logic         [            7:0] fid;
  logic         [            2:0] select;
  logic                           save;
  logic         [           15:0] vector;
  logic                           vector_bad;
  logic                           vector_cd;
  logic         [           31:0] current;
  logic         [           31:0] default_value;
  sm_arb_cfg_t                    arb_q;
  sm_coal_cfg_t                   coal_q;
  logic         [NUM_VECTORS-1:0] cd_q;
  logic         [            7:0] event_q;

  assign fid        = cdw10[7:0];
  assign select     = cdw10[10:8];
  assign save       = cdw10[31];
  assign vector     = cdw11[15:0];
  assign vector_bad = (vector >= 16'(NUM_VECTORS));

  always_comb begin
    vector_cd = 1'b0;
    for (int v = 0; v < NUM_VECTORS; v++) begin
      if (vector == 16'(v)) begin
        vector_cd = cd_q[v];
      end
    end
  end

  // DECODE
  always_comb begin
    status        = ST_SUCCESS;
    current       = '0;
    default_value = '0;
    case (fid)
      FID_ARB: begin
        current = {arb_q.weight_high, arb_q.weight_medium, arb_q.weight_low, 5'b0, arb_q.burst};
      end
      FID_QUEUES: begin
        current       = QUEUE_COUNT;
        default_value = QUEUE_COUNT;
        if (is_set && ((cdw11[15:0] == 16'hFFFF) || (cdw11[31:16] == 16'hFFFF))) begin
          status = ST_INVALID_FIELD;
        end
      end
      FID_COAL:  current = {16'h0, coal_q.time_100us, coal_q.threshold};
      FID_VECTOR: begin
        current       = {15'h0, vector_cd || (vector == '0), vector};
        default_value = {15'h0, (vector == '0), vector};
        if (vector_bad) begin
          status = ST_INVALID_FIELD;
        end
      end
      FID_EVENT: current = {24'h0, event_q};
      default:   status = ST_INVALID_FIELD;
    endcase

    if (is_set) begin
      dw0 = (fid == FID_QUEUES) ? QUEUE_COUNT : 32'h0;
      if (save) begin
        status = ST_FEATURE_NOT_SAVE;
      end
    end else if (select > SEL_CAPABILITIES) begin
      status = ST_INVALID_FIELD;
      dw0    = '0;
    end else if (select == SEL_CAPABILITIES) begin
      dw0 = FEATURE_CHANGEABLE;
    end else if (select == SEL_CURRENT) begin
      dw0 = current;
    end else begin
      dw0 = default_value;
    end
  end

  // FEATURE REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_q   <= '0;
      coal_q  <= '0;
      cd_q    <= '0;
      event_q <= '0;
    end else if (clear) begin
      arb_q   <= '0;
      coal_q  <= '0;
      cd_q    <= '0;
      event_q <= '0;
    end else if (commit) begin
      case (fid)
        FID_ARB: begin
          arb_q <= '{
              burst: cdw11[2:0],
              weight_low: cdw11[15:8],
              weight_medium: cdw11[23:16],
              weight_high: cdw11[31:24]
          };
        end
        FID_COAL:  coal_q <= '{time_100us: cdw11[15:8], threshold: cdw11[7:0]};
        FID_VECTOR: begin
          for (int v = 1; v < NUM_VECTORS; v++) begin
            if (vector == 16'(v)) begin
              cd_q[v] <= cdw11[16];
            end
          end
        end
        FID_EVENT: event_q <= cdw11[7:0];
        default:   ;
      endcase
    end
  end

  assign arb          = arb_q;
  assign coal         = coal_q;
  assign coal_off     = {cd_q[NUM_VECTORS-1:1], 1'b1};  // the admin vector is never coalesced
  assign event_enable = event_q;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{cdw10[30:11], cdw11[31:17], cd_q[0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
