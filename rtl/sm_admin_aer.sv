// Parked Asynchronous Event Requests and the pending and masked events they report.
module sm_admin_aer
  import sm_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input sm_ctrl_t regs_all_ctrl,

    // REQUESTS FROM THE COMMAND SEQUENCE
    input  logic        park_valid,  // taken only while full is low
    input  logic [15:0] park_cid,
    output logic        full,
    output logic        parked,

    // EVENT SOURCES
    input logic [7:0] smart_enable,       // Asynchronous Event Configuration
    input logic       error_event_valid,
    input logic [7:0] error_event_info,
    input logic       smart_event_valid,
    input logic [7:0] smart_event_info,
    input logic       note_event_valid,
    input logic       read_done_valid,
    input logic [7:0] read_done_lid,

    // COMPLETIONS
    output logic                cqe_valid,
    output logic [        15:0] cqe_cid,
    output logic [STATUS_W-1:0] cqe_status,
    output logic [        31:0] cqe_dw0,
    input  logic                cqe_ready
);

  localparam int AER_DEPTH = 4;
  localparam int AER_CNT_W = $clog2(AER_DEPTH + 1);
  localparam int TYPES = 3;
  localparam int TYPE_ERROR = 0;
  localparam int TYPE_SMART = 1;
  localparam int TYPE_NOTE = 2;
  localparam logic [2:0] SMART_WARNING_BIT = 3'd2;  // reliability degraded

  function automatic logic [2:0] event_type(input int index);
    case (index)
      TYPE_ERROR: return 3'd0;
      TYPE_SMART: return 3'd1;
      default:    return 3'd7;
    endcase
  endfunction

  function automatic logic [7:0] event_log(input int index);
    case (index)
      TYPE_ERROR: return LID_ERROR;
      TYPE_SMART: return LID_SMART;
      default:    return LID_CHUNK_NOTE;
    endcase
  endfunction

  // PARKED REQUESTS
  logic                 park_room;  // never low, since full holds requests back
  logic                 head_valid;
  logic                 head_pop;
  logic [         15:0] head_cid;
  logic [AER_CNT_W-1:0] queued;
  logic                 out_valid_q;
  logic                 out_load;

  sm_fifo #(
      .WIDTH(16),
      .DEPTH(AER_DEPTH)
  ) u_parked (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (park_valid),
      .in_ready (park_room),
      .in_data  (park_cid),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head_cid),
      .count    (queued)
  );

  // A request in the completion register still counts against the limit.
  assign full   = (queued + AER_CNT_W'(out_valid_q)) >= AER_CNT_W'(AER_DEPTH);
  assign parked = head_valid || out_valid_q;

  // PENDING EVENTS AND MASKS
  logic [TYPES-1:0]      raise;
  logic [TYPES-1:0][7:0] raise_info;
  logic [TYPES-1:0]      unmask;
  logic [TYPES-1:0]      pending_q;
  logic [TYPES-1:0][7:0] info_q;
  logic [TYPES-1:0]      mask_q;
  logic [TYPES-1:0]      open_mask;
  logic [TYPES-1:0]      deliver;
  logic                  cancel;

  assign cancel = regs_all_ctrl.cancel;

  assign raise[TYPE_ERROR] = error_event_valid;
  assign raise[TYPE_SMART] = smart_event_valid && smart_enable[SMART_WARNING_BIT];
  assign raise[TYPE_NOTE] = note_event_valid;
  assign raise_info[TYPE_ERROR] = error_event_info;
  assign raise_info[TYPE_SMART] = smart_event_info;
  assign raise_info[TYPE_NOTE] = 8'h00;

  assign unmask[TYPE_ERROR] = read_done_valid && (read_done_lid == LID_ERROR);
  assign unmask[TYPE_SMART] = read_done_valid && (read_done_lid == LID_SMART);
  assign unmask[TYPE_NOTE] = read_done_valid && (read_done_lid == LID_CHUNK_NOTE);

  // An event in the cycle of an unmasking read counts as after the read.
  assign open_mask = mask_q & ~unmask;

  // error first, then SMART, then vendor
  always_comb begin
    deliver = '0;
    if (out_load && !cancel) begin
      for (int i = TYPES - 1; i >= 0; i--) begin
        if (pending_q[i]) begin
          deliver = '0;
          deliver[i] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      mask_q    <= '0;
    end else if (regs_all_ctrl.queues_clear) begin
      pending_q <= '0;
      mask_q    <= '0;
    end else begin
      pending_q <= (pending_q & ~deliver) | (raise & ~pending_q & ~open_mask);
      mask_q    <= open_mask | deliver;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < TYPES; i++) begin
      if (raise[i] && !pending_q[i]) begin
        info_q[i] <= raise_info[i];
      end
    end
  end

  // COMPLETION REGISTER
  logic [31:0] event_dw0;

  always_comb begin
    event_dw0 = '0;
    for (int i = 0; i < TYPES; i++) begin
      if (deliver[i]) begin
        event_dw0 = {8'h00, event_log(i), info_q[i], 5'b0, event_type(i)};
      end
    end
  end

  assign out_load = !out_valid_q && head_valid && (cancel || (pending_q != '0));
  assign head_pop = out_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= 1'b1;
    end else if (cqe_ready) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      cqe_cid    <= head_cid;
      cqe_status <= cancel ? ST_ABORT_SQ_DELETED : ST_SUCCESS;
      cqe_dw0    <= cancel ? 32'h0 : event_dw0;
    end
  end

  assign cqe_valid = out_valid_q;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{regs_all_ctrl, smart_enable, park_room};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
