// SQ fetch arbitration: round robin, or weighted round robin with urgent and admin classes.
module sm_queue_arb
  import sm_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic [           2:0]      ams,            // CC.AMS
    input  logic [           7:0]      weight_high,    // zero based
    input  logic [           7:0]      weight_medium,
    input  logic [           7:0]      weight_low,
    input  logic [NUM_QUEUES-1:0]      sq_ready,       // SQ has entries and room to fetch them
    input  logic [NUM_QUEUES-1:0][1:0] sq_prio,        // WRR class of each SQ
    input  logic [NUM_QUEUES-1:0]      busy,           // SQ already in the fetch pipeline
    input  logic                       grant_enable,   // fetch allowed
    input  logic                       advance,        // fetch pipeline takes the winner
    input  logic                       issue_valid,    // commands fetched, for the class credits
    input  logic [           2:0]      issue_class,
    input  logic [           2:0]      issue_count,
    output logic                       winner_valid,
    output logic [     QID_W-1:0]      winner_index,
    output logic [           2:0]      winner_class
);

  // Classes. CLASS_ALL stands for every SQ in round-robin mode.
  localparam logic [2:0] CLASS_ADMIN = 3'd0;
  localparam logic [2:0] CLASS_URGENT = 3'd1;
  localparam logic [2:0] CLASS_HIGH = 3'd2;
  localparam logic [2:0] CLASS_MEDIUM = 3'd3;
  localparam logic [2:0] CLASS_LOW = 3'd4;
  localparam logic [2:0] CLASS_ALL = 3'd5;
  localparam int CLASSES = 8;  // six classes, padded to what a class index addresses
  localparam int CREDIT_W = 9;

  localparam logic [1:0] PRIO_URGENT = 2'b00;
  localparam logic [1:0] PRIO_HIGH = 2'b01;
  localparam logic [1:0] PRIO_MEDIUM = 2'b10;

  // ELIGIBILITY STAGE
  logic [NUM_QUEUES-1:0]                 ready_q;
  logic [   CLASSES-1:0][NUM_QUEUES-1:0] class_mask_q;

  // CLASS STAGE
  logic [NUM_QUEUES-1:0]                 ready_d_q;
  logic [   CLASSES-1:0][NUM_QUEUES-1:0] class_mask_d_q;
  logic [   CLASSES-1:0]                 class_any_q;

  // PICK STAGE
  logic                                  wrr_mode;
  logic [           2:0]                 class_pick;
  logic                                  credit_reload;
  logic [  CREDIT_W-1:0]                 credit_high_q;
  logic [  CREDIT_W-1:0]                 credit_medium_q;
  logic [  CREDIT_W-1:0]                 credit_low_q;
  logic [   CLASSES-1:0][     QID_W-1:0] last_q;
  logic [NUM_QUEUES-1:0]                 request;
  logic                                  pick_valid;
  logic [     QID_W-1:0]                 pick_index;
  logic                                  winner_valid_q;
  logic [     QID_W-1:0]                 winner_index_q;
  logic [           2:0]                 winner_class_q;

  assign wrr_mode = (ams == 3'b001);

  // ELIGIBILITY
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q      <= '0;
      class_mask_q <= '0;
    end else begin
      ready_q <= grant_enable ? sq_ready : '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        class_mask_q[CLASS_ADMIN][q]  <= (q == 0);
        class_mask_q[CLASS_URGENT][q] <= (q != 0) && (sq_prio[q] == PRIO_URGENT);
        class_mask_q[CLASS_HIGH][q]   <= (q != 0) && (sq_prio[q] == PRIO_HIGH);
        class_mask_q[CLASS_MEDIUM][q] <= (q != 0) && (sq_prio[q] == PRIO_MEDIUM);
        class_mask_q[CLASS_LOW][q]    <= (q != 0) && (sq_prio[q] == 2'b11);
        class_mask_q[CLASS_ALL][q]    <= 1'b1;
      end
    end
  end

  // CLASS OCCUPANCY
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_d_q      <= '0;
      class_mask_d_q <= '0;
      class_any_q    <= '0;
    end else begin
      ready_d_q      <= ready_q;
      class_mask_d_q <= class_mask_q;
      for (int c = 0; c < CLASSES; c++) begin
        class_any_q[c] <= |(ready_q & class_mask_q[c]);
      end
    end
  end

  // CLASS CHOICE
  // Admin, then urgent, go first. High, medium and low share the rest by
  // weight, and every credit is reloaded once no waiting class has any left.
  always_comb begin
    class_pick    = CLASS_ALL;
    credit_reload = 1'b0;
    if (wrr_mode) begin
      if (class_any_q[CLASS_ADMIN]) begin
        class_pick = CLASS_ADMIN;
      end else if (class_any_q[CLASS_URGENT]) begin
        class_pick = CLASS_URGENT;
      end else if (class_any_q[CLASS_HIGH] && (credit_high_q != '0)) begin
        class_pick = CLASS_HIGH;
      end else if (class_any_q[CLASS_MEDIUM] && (credit_medium_q != '0)) begin
        class_pick = CLASS_MEDIUM;
      end else if (class_any_q[CLASS_LOW] && (credit_low_q != '0)) begin
        class_pick = CLASS_LOW;
      end else begin
        credit_reload = 1'b1;
        if (class_any_q[CLASS_HIGH]) begin
          class_pick = CLASS_HIGH;
        end else if (class_any_q[CLASS_MEDIUM]) begin
          class_pick = CLASS_MEDIUM;
        end else begin
          class_pick = CLASS_LOW;
        end
      end
    end
  end

  assign request = ready_d_q & class_mask_d_q[class_pick] & ~busy;

  sm_queue_rr #(
      .N(NUM_QUEUES)
  ) u_pick (
      .request(request),
      .last   (last_q[class_pick]),
      .valid  (pick_valid),
      .index  (pick_index)
  );

  // WINNER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      winner_valid_q <= 1'b0;
      winner_index_q <= '0;
      winner_class_q <= CLASS_ALL;
      last_q         <= '0;
    end else if (advance) begin
      winner_valid_q <= pick_valid && grant_enable;
      winner_index_q <= pick_index;
      winner_class_q <= class_pick;
      if (pick_valid && grant_enable) begin
        last_q[class_pick] <= pick_index;
      end
    end
  end

  assign winner_valid = winner_valid_q;
  assign winner_index = winner_index_q;
  assign winner_class = winner_class_q;

  // CLASS CREDITS
  function automatic logic [CREDIT_W-1:0] spend(input logic [CREDIT_W-1:0] credit,
                                                input logic [2:0] count);
    return (credit > CREDIT_W'(count)) ? credit - CREDIT_W'(count) : '0;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_high_q   <= '0;
      credit_medium_q <= '0;
      credit_low_q    <= '0;
    end else if (advance && pick_valid && grant_enable && credit_reload) begin
      credit_high_q   <= CREDIT_W'(weight_high) + 1'b1;
      credit_medium_q <= CREDIT_W'(weight_medium) + 1'b1;
      credit_low_q    <= CREDIT_W'(weight_low) + 1'b1;
    end else if (issue_valid) begin
      case (issue_class)
        CLASS_HIGH:   credit_high_q   <= spend(credit_high_q, issue_count);
        CLASS_MEDIUM: credit_medium_q <= spend(credit_medium_q, issue_count);
        CLASS_LOW:    credit_low_q    <= spend(credit_low_q, issue_count);
        default: ;
      endcase
    end
  end

endmodule
