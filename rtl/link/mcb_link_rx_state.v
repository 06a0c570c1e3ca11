// Link receive state and sequence check

module mcb_link_rx_state #(
    parameter integer SEQ_W  = 8,
    parameter integer LOOP_W = 16
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              valid_s2,
    input  wire              crc_good_s2,
    input  wire [      31:0] ctrl_s2,
    input  wire              tx_replay_limit_hit,
    input  wire              tx_loop_valid,
    input  wire [LOOP_W-1:0] tx_loop_cycles,
    input  wire              cfg_link_enable,
    output wire              accept_s2,
    output wire              start_s2,
    output wire              kind_error_s2,
    output wire              link_up,
    output wire              link_down,
    output wire              init_seen,
    output wire [ SEQ_W-1:0] ack_seq,
    output wire              replay_req,
    output wire              replay_epoch,
    output reg               peer_valid,
    output reg  [ SEQ_W-1:0] peer_ack,
    output reg               peer_replay_req,
    output reg               peer_replay_epoch,
    output reg               peer_credit_valid,
    output reg  [      11:0] peer_credit,
    output reg               stat_crc_error,
    output reg               stat_seq_error,
    output reg               stat_peer_reset,
    output wire              link_enabled
);

  // Only the control field layout is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mcb_flit.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [1:0] StateDisabled = 2'd0;
  localparam [1:0] StateInit = 2'd1;
  localparam [1:0] StateUp = 2'd2;
  localparam [1:0] StateDown = 2'd3;
  localparam integer CreditW = 4 * MCB_CREDIT_W;

  reg [1:0] state_q;
  reg [1:0] state_next;
  reg init_seen_q;
  reg peer_started_q;
  reg waiting_q;
  reg epoch_q;
  reg [LOOP_W-1:0] since_ask_q;
  reg due_q;
  reg good_seen_q;
  reg [SEQ_W-1:0] ack_q;
  reg [SEQ_W-1:0] expected_q;

  // Decode the control field
  wire [1:0] kind_s2 = ctrl_s2[MCB_CTRL_KIND_LSB+:2];
  wire flag_s2 = ctrl_s2[MCB_CTRL_FLAG_BIT];
  wire [SEQ_W-1:0] seq_s2 = ctrl_s2[MCB_CTRL_SEQ_LSB+:SEQ_W];
  wire good_s2 = valid_s2 && crc_good_s2;
  wire bad_s2 = valid_s2 && !crc_good_s2;
  wire init_s2 = good_s2 && (kind_s2 == MCB_KIND_INIT);
  wire seq_kind_s2 = good_s2 && (kind_s2 == MCB_KIND_SEQ);
  wire link_kind_s2 = good_s2 && ((kind_s2 == MCB_KIND_SEQ) || (kind_s2 == MCB_KIND_IDLE));
  wire other_s2 = good_s2 && (kind_s2 != MCB_KIND_INIT);

  // Bring the link up on an init with init-seen, or on any non-init flit after an init
  // A flit of the unused kind also starts the link, and is then dropped as a protocol error.
  wire start_init_s2 = (state_q == StateInit) && init_s2 && flag_s2;
  wire start_flit_s2 = (state_q == StateInit) && init_seen_q && other_s2;
  wire up_s2 = (state_q == StateUp) || start_flit_s2;

  // Treat an init after the peer started sequencing as a peer reset
  wire peer_reset_s2 = (state_q == StateUp) && init_s2 && peer_started_q;

  // Compare against the expected sequence number
  wire [SEQ_W-1:0] seq_diff_s2 = seq_s2 - expected_q;
  wire in_order_s2 = (seq_s2 == expected_q);
  wire ahead_s2 = !seq_diff_s2[SEQ_W-1] && !in_order_s2;
  wire seq_gap_s2 = up_s2 && seq_kind_s2 && ahead_s2;
  wire crc_fault_s2 = (state_q == StateUp) && bad_s2;
  wire fault_s2 = seq_gap_s2 || crc_fault_s2;
  wire waiting_next = fault_s2 || (waiting_q && !accept_s2);

  // Ask again while waiting only once a replay loop has passed since the last request
  // A fault that arrives sooner was sent before the peer could serve that request, and its replay
  // resends it. due_q is registered from the count so that the request path sees a single flop. A
  // bad CRC also needs a good flit since the last request, so that a dead direction is left to the
  // peer's timer and does not run up its replay count once a loop.
  wire again_s2 = due_q && (seq_gap_s2 || (crc_fault_s2 && good_seen_q));
  wire ask_s2 = waiting_q ? again_s2 : fault_s2;
  wire epoch_next = epoch_q ^ ask_s2;

  wire [LOOP_W-1:0] since_step = (&since_ask_q) ? since_ask_q : since_ask_q + 1'b1;
  wire [LOOP_W-1:0] since_first = {{(LOOP_W - 1) {1'b0}}, 1'b1};
  wire due_after_step = tx_loop_valid && (since_step >= tx_loop_cycles);
  wire due_after_ask = tx_loop_valid && (since_first >= tx_loop_cycles);

  assign accept_s2 = up_s2 && seq_kind_s2 && in_order_s2;
  assign start_s2 = start_init_s2 || start_flit_s2;
  assign kind_error_s2 = up_s2 && good_s2 && (kind_s2 != MCB_KIND_SEQ) &&
      (kind_s2 != MCB_KIND_IDLE) && (kind_s2 != MCB_KIND_INIT);

  // Next link state
  always @* begin
    state_next = state_q;
    case (state_q)
      StateDisabled: begin
        if (cfg_link_enable) begin
          state_next = StateInit;
        end
      end
      StateInit: begin
        if (tx_replay_limit_hit) begin
          state_next = StateDown;
        end else if (start_s2) begin
          state_next = StateUp;
        end
      end
      StateUp: begin
        if (tx_replay_limit_hit || peer_reset_s2) begin
          state_next = StateDown;
        end
      end
      default: state_next = StateDown;
    endcase
  end

  // Link state registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= StateDisabled;
      init_seen_q <= 1'b0;
      peer_started_q <= 1'b0;
    end else begin
      state_q <= state_next;
      if ((state_q == StateInit) && init_s2) begin
        init_seen_q <= 1'b1;
      end
      if (up_s2 && other_s2) begin
        peer_started_q <= 1'b1;
      end
    end
  end

  // Sequence and replay request state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= 1'b0;
      epoch_q <= 1'b0;
      since_ask_q <= {LOOP_W{1'b0}};
      due_q <= 1'b0;
      good_seen_q <= 1'b0;
      ack_q <= {SEQ_W{1'b1}};
      expected_q <= {SEQ_W{1'b0}};
    end else begin
      waiting_q <= waiting_next && (state_next != StateDown);
      epoch_q <= epoch_next;
      since_ask_q <= ask_s2 ? since_first : since_step;
      due_q <= ask_s2 ? due_after_ask : due_after_step;
      good_seen_q <= !ask_s2 && (good_seen_q || good_s2);
      if (accept_s2) begin
        ack_q <= seq_s2;
        expected_q <= expected_q + 1'b1;
      end
    end
  end

  // Report peer fields and events a cycle later
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peer_valid <= 1'b0;
      peer_ack <= {SEQ_W{1'b0}};
      peer_replay_req <= 1'b0;
      peer_replay_epoch <= 1'b0;
      peer_credit_valid <= 1'b0;
      peer_credit <= {CreditW{1'b0}};
      stat_crc_error <= 1'b0;
      stat_seq_error <= 1'b0;
      stat_peer_reset <= 1'b0;
    end else begin
      peer_valid <= up_s2 && link_kind_s2;
      if (up_s2 && link_kind_s2) begin
        peer_ack <= ctrl_s2[MCB_CTRL_ACK_LSB+:SEQ_W];
        peer_replay_req <= flag_s2;
        peer_replay_epoch <= ctrl_s2[MCB_CTRL_EPOCH_BIT];
      end
      peer_credit_valid <= accept_s2;
      if (accept_s2) begin
        peer_credit <= ctrl_s2[MCB_CTRL_CRD_REQ_LSB+:CreditW];
      end
      stat_crc_error  <= bad_s2 && ((state_q == StateInit) || (state_q == StateUp));
      stat_seq_error  <= seq_gap_s2 && !waiting_q;
      stat_peer_reset <= peer_reset_s2;
    end
  end

  // Raise the replay request in the cycle the error is found, to save a cycle of the replay
  // loop. It drops only with the registered state, so it always pairs with the acknowledge
  // that goes out with it.
  assign replay_req = waiting_q || fault_s2;
  assign replay_epoch = epoch_next;

  assign link_up = (state_q == StateUp);
  assign link_down = (state_q == StateDown);
  assign link_enabled = (state_q != StateDisabled);
  assign init_seen = init_seen_q;
  assign ack_seq = ack_q;

endmodule
