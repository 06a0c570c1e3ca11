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

  // Request carriers that may be lost in a row, the lead of the peer's last flit before a replay,
  // and the carriers that outlast the loss
  localparam [LOOP_W:0] LossSlack = 3;
  localparam [LOOP_W:0] SeqSlack = 2;
  localparam integer CarryW = 3;
  localparam [CarryW-1:0] CarryEnough = 3'd4;

  reg [1:0] state_q;
  reg [1:0] state_next;
  reg init_seen_q;
  reg peer_started_q;
  reg waiting_q;
  reg epoch_q;
  reg [LOOP_W-1:0] since_ask_q;
  reg loop_passed_q;
  reg due_seq_q;
  reg due_q;
  reg ask_pending_q;
  reg good_seen_q;
  reg [CarryW-1:0] carried_q;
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

  // Ask again while waiting only once the replay of the last request must have begun
  // Up to LossSlack carriers of a request can be lost, so a bad CRC that arrives before the loop
  // plus LossSlack may be a flit sent ahead of that replay, and its replay resends it. The peer's
  // last sequenced flit before a replay leads the first replayed flit by SeqSlack edges, so a flit
  // ahead counts from the loop plus SeqSlack. A fault from one loop on is held in ask_pending_q and
  // asks at the full wait if the wait has not ended. A bad CRC also needs a good flit since the last
  // request, so that a dead direction is left to the peer's timer and does not run up its replay
  // count once a loop.
  wire crc_cause_s2 = crc_fault_s2 && good_seen_q;
  wire again_cause_s2 = seq_gap_s2 || crc_cause_s2;
  wire again_s2 = (due_seq_q && seq_gap_s2) ||
      (due_q && (crc_cause_s2 || (ask_pending_q && !accept_s2)));

  // Toggle on entering a wait only once the last epoch has been carried past the loss allowance
  // Otherwise the epoch could return to the value that the peer last served before any carrier of
  // the toggle reached it. The new wait then asks with the request already carried. The flag stays
  // raised until then even if the wait has ended, because a flit with the new epoch and no flag
  // would update the peer's served epoch without a replay.
  wire carried_enough = (carried_q >= CarryEnough);
  wire enter_s2 = fault_s2 && !waiting_q;
  wire ask_s2 = waiting_q ? again_s2 : (enter_s2 && carried_enough);
  wire renew_s2 = waiting_q ? again_s2 : fault_s2;
  wire epoch_next = epoch_q ^ ask_s2;
  wire ask_pending_next = waiting_next && !renew_s2 &&
      (ask_pending_q || (loop_passed_q && again_cause_s2));

  // Compare the time since the last request with the loop and with the loop plus the loss slack
  wire [LOOP_W-1:0] since_step = (&since_ask_q) ? since_ask_q : since_ask_q + 1'b1;
  wire [LOOP_W-1:0] since_first = {{(LOOP_W - 1) {1'b0}}, 1'b1};
  wire [LOOP_W:0] loop_seq = {1'b0, tx_loop_cycles} + SeqSlack;
  wire [LOOP_W:0] loop_late = {1'b0, tx_loop_cycles} + LossSlack;
  wire passed_after_step = tx_loop_valid && (since_step >= tx_loop_cycles);
  wire passed_after_ask = tx_loop_valid && (since_first >= tx_loop_cycles);
  wire seq_after_step = tx_loop_valid && ({1'b0, since_step} >= loop_seq);
  wire seq_after_ask = tx_loop_valid && ({1'b0, since_first} >= loop_seq);
  wire due_after_step = tx_loop_valid && ({1'b0, since_step} >= loop_late);
  wire due_after_ask = tx_loop_valid && ({1'b0, since_first} >= loop_late);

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
      loop_passed_q <= 1'b0;
      due_seq_q <= 1'b0;
      due_q <= 1'b0;
      ask_pending_q <= 1'b0;
      good_seen_q <= 1'b0;
      carried_q <= CarryEnough;
      ack_q <= {SEQ_W{1'b1}};
      expected_q <= {SEQ_W{1'b0}};
    end else begin
      waiting_q <= waiting_next && (state_next != StateDown);
      epoch_q <= epoch_next;
      since_ask_q <= renew_s2 ? since_first : since_step;
      loop_passed_q <= renew_s2 ? passed_after_ask : passed_after_step;
      due_seq_q <= renew_s2 ? seq_after_ask : seq_after_step;
      due_q <= renew_s2 ? due_after_ask : due_after_step;
      ask_pending_q <= ask_pending_next;
      good_seen_q <= !renew_s2 && (good_seen_q || good_s2);
      if (ask_s2) begin
        carried_q <= {{(CarryW - 1) {1'b0}}, 1'b1};
      end else if (!carried_enough) begin
        carried_q <= carried_q + 1'b1;
      end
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
  assign replay_req = waiting_q || fault_s2 || (!carried_enough && (state_q == StateUp));
  assign replay_epoch = epoch_next;

  assign link_up = (state_q == StateUp);
  assign link_down = (state_q == StateDown);
  assign link_enabled = (state_q != StateDisabled);
  assign init_seen = init_seen_q;
  assign ack_seq = ack_q;

endmodule
