// Link receiver checkers

module mcb_link_rx_sva #(
    parameter integer SEQ_W = 8,
    parameter integer SNP_CREDITS = 64,
    parameter integer RSP_CREDITS = 128,
    parameter integer DAT_CREDITS = 128,
    parameter integer REQ_DEPTH = 128,
    parameter integer SNP_DEPTH = 64,
    parameter integer RSP_DEPTH = 128,
    parameter integer DAT_DEPTH = 128,
    parameter integer LOOP_W = 16
) (
    input logic clk,
    input logic rst_n,
    input logic req_valid,
    input logic req_ready,
    input logic [127:0] req_hdr,
    input logic [511:0] req_data,
    input logic snp_valid,
    input logic snp_ready,
    input logic [127:0] snp_hdr,
    input logic rsp_valid,
    input logic rsp_ready,
    input logic [127:0] rsp_hdr,
    input logic dat_valid,
    input logic dat_ready,
    input logic [127:0] dat_hdr,
    input logic [511:0] dat_data,
    input logic req_credit_free,
    input logic snp_credit_free,
    input logic [7:0] cfg_req_credits,
    input logic tx_return_take,
    input logic [2:0] tx_return_req,
    input logic [2:0] tx_return_snp,
    input logic [2:0] tx_return_rsp,
    input logic [2:0] tx_return_dat,
    input logic link_up,
    input logic link_down,
    input logic init_seen,
    input logic [SEQ_W-1:0] ack_seq,
    input logic replay_req,
    input logic replay_epoch,
    input logic peer_valid,
    input logic peer_credit_valid,
    input logic [7:0] return_req,
    input logic [7:0] return_snp,
    input logic [7:0] return_rsp,
    input logic [7:0] return_dat,
    input logic accept_s2,
    input logic start_s2,
    input logic req_push,
    input logic req_overflow,
    input logic req_hold_valid_q,
    input logic req_line_valid_s2,
    input logic req_new_valid_s2,
    input logic snp_valid_s2,
    input logic snp_overflow,
    input logic rsp_valid_s2,
    input logic snp_head_valid,
    input logic [$clog2(SNP_DEPTH):0] rsp_head_tag,
    input logic [$clog2(SNP_DEPTH):0] snp_out_count,
    input logic rsp_overflow,
    input logic dat_overflow,
    input logic rsp_pop,
    input logic dat_pop,
    input logic [$clog2(REQ_DEPTH):0] req_count,
    input logic [$clog2(SNP_DEPTH):0] snp_count,
    input logic [$clog2(RSP_DEPTH):0] rsp_count,
    input logic [$clog2(DAT_DEPTH):0] dat_count,
    input logic waiting_q,
    input logic [SEQ_W-1:0] expected_q,
    input logic [2:0] line_remain_q,
    input logic [1:0] req_head_count,
    input logic req_stage_valid,
    input logic [$clog2(REQ_DEPTH):0] req_stored,
    input logic req_read_pending,
    input logic [1:0] snp_head_count,
    input logic snp_stage_valid,
    input logic [$clog2(SNP_DEPTH):0] snp_stored,
    input logic snp_read_pending,
    input logic [1:0] rsp_head_count,
    input logic rsp_stage_valid,
    input logic [$clog2(RSP_DEPTH):0] rsp_stored,
    input logic rsp_read_pending,
    input logic rsp_read_issue,
    input logic rsp_bypass,
    input logic rsp_head_load,
    input logic [1:0] rsp_head_left,
    input logic [1:0] dat_head_count,
    input logic dat_stage_valid,
    input logic [$clog2(DAT_DEPTH):0] dat_stored,
    input logic dat_read_pending,
    input logic dat_read_issue,
    input logic dat_bypass,
    input logic dat_head_load,
    input logic [1:0] dat_head_left,
    input logic cfg_link_enable,
    input logic link_enabled,
    input logic stat_crc_error,
    input logic stat_seq_error,
    input logic stat_peer_reset,
    input logic tx_replay_limit_hit,
    input logic tx_loop_valid,
    input logic [LOOP_W-1:0] tx_loop_cycles,
    input logic stat_proto_error,
    input logic malformed_s2,
    input logic [2:0] drop_req_s3,
    input logic [2:0] drop_snp_s3,
    input logic [2:0] drop_rsp_s3,
    input logic [2:0] drop_dat_s3,
    input logic valid_s1,
    input logic valid_s2,
    input logic crc_good_s2,
    input logic [31:0] ctrl_s2
);

  localparam integer ReqCountW = $clog2(REQ_DEPTH) + 1;
  localparam integer SnpCountW = $clog2(SNP_DEPTH) + 1;
  localparam integer RspCountW = $clog2(RSP_DEPTH) + 1;
  localparam integer DatCountW = $clog2(DAT_DEPTH) + 1;
  localparam [ReqCountW-1:0] ReqFull = REQ_DEPTH[ReqCountW-1:0];
  localparam [SnpCountW-1:0] SnpFull = SNP_DEPTH[SnpCountW-1:0];
  localparam [RspCountW-1:0] RspFull = RSP_DEPTH[RspCountW-1:0];
  localparam [DatCountW-1:0] DatFull = DAT_DEPTH[DatCountW-1:0];
  localparam [7:0] SnpAdvertised = SNP_CREDITS[7:0];
  localparam [7:0] RspAdvertised = RSP_CREDITS[7:0];
  localparam [7:0] DatAdvertised = DAT_CREDITS[7:0];

  // Hold each output until it is taken
  wire req_stall = req_valid && !req_ready;
  wire snp_stall = snp_valid && !snp_ready;
  wire rsp_stall = rsp_valid && !rsp_ready;
  wire dat_stall = dat_valid && !dat_ready;

  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) req_stall |=> req_valid);
  a_req_hdr_stable :
  assert property (@(posedge clk) disable iff (!rst_n) req_stall |=> $stable(req_hdr));
  a_req_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) req_stall |=> $stable(req_data));
  a_snp_held :
  assert property (@(posedge clk) disable iff (!rst_n) snp_stall |=> snp_valid);
  a_snp_hdr_stable :
  assert property (@(posedge clk) disable iff (!rst_n) snp_stall |=> $stable(snp_hdr));
  a_rsp_held :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_stall |=> rsp_valid);
  a_rsp_hdr_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_stall |=> $stable(rsp_hdr));
  a_dat_held :
  assert property (@(posedge clk) disable iff (!rst_n) dat_stall |=> dat_valid);
  a_dat_hdr_stable :
  assert property (@(posedge clk) disable iff (!rst_n) dat_stall |=> $stable(dat_hdr));
  a_dat_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) dat_stall |=> $stable(dat_data));

  // Never lose a message for lack of room
  a_req_room :
  assert property (@(posedge clk) disable iff (!rst_n) !req_overflow && (req_count <= ReqFull));
  a_snp_room :
  assert property (@(posedge clk) disable iff (!rst_n) !snp_overflow && (snp_count <= SnpFull));
  a_req_hold_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(req_hold_valid_q && req_line_valid_s2 && req_new_valid_s2));
  a_rsp_room :
  assert property (@(posedge clk) disable iff (!rst_n) !rsp_overflow && (rsp_count <= RspFull));
  a_dat_room :
  assert property (@(posedge clk) disable iff (!rst_n) !dat_overflow && (dat_count <= DatFull));
  a_req_credits_fit :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(cfg_req_credits) <= REQ_DEPTH);
  a_snp_credits_fit :
  assert property (@(posedge clk) SNP_CREDITS <= SNP_DEPTH);
  a_rsp_credits_fit :
  assert property (@(posedge clk) RSP_CREDITS <= RSP_DEPTH);
  a_dat_credits_fit :
  assert property (@(posedge clk) DAT_CREDITS <= DAT_DEPTH);

  // Advance the acknowledge by one per accepted flit
  logic [SEQ_W-1:0] ack_before;

  always_ff @(posedge clk) ack_before <= ack_seq;

  a_ack_step :
  assert property (@(posedge clk) disable iff (!rst_n) accept_s2 |=> ack_seq == ack_before + 1'b1);
  a_ack_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !accept_s2 |=> $stable(ack_seq));
  a_accept_up :
  assert property (@(posedge clk) disable iff (!rst_n) accept_s2 |-> !link_down);

  // Link state moves DISABLED to INIT to UP to DOWN only
  a_enable_sticks :
  assert property (@(posedge clk) disable iff (!rst_n) link_enabled |=> link_enabled);
  a_enable_follows_cfg :
  assert property (@(posedge clk) disable iff (!rst_n) !link_enabled |=> link_enabled == $past(
      cfg_link_enable
  ));
  a_state_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) !(link_up && link_down));
  a_down_absorbs :
  assert property (@(posedge clk) disable iff (!rst_n) link_down |=> link_down);
  a_up_stays :
  assert property (@(posedge clk) disable iff (!rst_n) link_up |=> link_up || link_down);
  a_up_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) link_up |-> init_seen);
  a_init_seen_sticks :
  assert property (@(posedge clk) disable iff (!rst_n) init_seen |=> init_seen);
  a_down_silent :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_down |=> !peer_valid && !peer_credit_valid && !replay_req);
  a_peer_up :
  assert property (@(posedge clk) disable iff (!rst_n) peer_valid |-> link_up || link_down);

  // Go down only on a peer reset or the replay limit
  a_down_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_down && !$past(link_down) |-> stat_peer_reset || $past(tx_replay_limit_hit));

  // Request a replay in every flit while waiting for the expected sequence number
  a_wait_requests :
  assert property (@(posedge clk) disable iff (!rst_n) waiting_q |-> replay_req);

  // Count the cycles since the last request and since the last toggle of the epoch
  localparam [1:0] KindSeq = 2'd1;
  localparam logic [LOOP_W:0] LossSlack = 3;
  localparam logic [LOOP_W:0] SeqSlack = 2;
  localparam integer CarriedEnough = 4;

  wire [SEQ_W-1:0] distance = ctrl_s2[SEQ_W-1:0] - expected_q;
  wire seq_ahead = (link_up || start_s2) && valid_s2 && crc_good_s2 && (ctrl_s2[29:28] == KindSeq) &&
      (distance != '0) && !distance[SEQ_W-1];
  wire crc_bad = link_up && valid_s2 && !crc_good_s2;
  logic good_since_q;
  wire fault = seq_ahead || crc_bad;
  wire enter = fault && !waiting_q;
  wire cause = seq_ahead || (crc_bad && good_since_q);
  wire ask_enter;
  wire ask_again;
  wire toggle = ask_enter || ask_again;
  wire renew = enter || ask_again;

  logic [LOOP_W:0] since_request_q;
  logic [2:0] since_toggle_q;
  logic loop_valid_q;
  logic [LOOP_W-1:0] loop_cycles_q;
  logic pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_valid_q  <= 1'b0;
      loop_cycles_q <= '0;
    end else begin
      loop_valid_q  <= tx_loop_valid;
      loop_cycles_q <= tx_loop_cycles;
    end
  end

  wire loop_passed = loop_valid_q && (since_request_q >= {1'b0, loop_cycles_q});
  wire loop_late = loop_valid_q && (since_request_q >= {1'b0, loop_cycles_q} + LossSlack);
  wire loop_seq = loop_valid_q && (since_request_q >= {1'b0, loop_cycles_q} + SeqSlack);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_request_q <= '0;
      since_toggle_q <= 3'(CarriedEnough);
      good_since_q <= 1'b0;
      pending_q <= 1'b0;
    end else begin
      if (renew) begin
        since_request_q <= (LOOP_W + 1)'(1);
        good_since_q <= 1'b0;
      end else begin
        if (since_request_q <= {1'b0, {LOOP_W{1'b1}}}) begin
          since_request_q <= since_request_q + 1'b1;
        end
        if (valid_s2 && crc_good_s2) begin
          good_since_q <= 1'b1;
        end
      end
      if (toggle) begin
        since_toggle_q <= 3'd1;
      end else if (since_toggle_q < 3'(CarriedEnough)) begin
        since_toggle_q <= since_toggle_q + 1'b1;
      end
      pending_q <= (fault || (waiting_q && !accept_s2)) && !renew &&
          (pending_q || (waiting_q && loop_passed && cause));
    end
  end

  // Toggle the epoch when a wait starts, once the last toggle has been carried past the loss
  // allowance, and while waiting on a flit ahead once a measured replay loop plus 2 has passed since
  // the last request, or on a bad CRC after a good flit once the loop plus the loss allowance has
  // passed. A fault from one loop on asks at that point if the wait lasts. The loop is taken a cycle late, as the receiver registers
  // its comparison.
  assign ask_enter = enter && (since_toggle_q >= 3'(CarriedEnough));
  assign ask_again = waiting_q && ((loop_seq && seq_ahead) ||
      (loop_late && ((crc_bad && good_since_q) || (pending_q && !accept_s2))));

  a_epoch_toggle :
  assert property (@(posedge clk) disable iff (!rst_n) toggle |-> $changed(replay_epoch));
  a_epoch_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !toggle |-> $stable(replay_epoch));

  // Carry a toggled epoch with the request flag past the loss allowance
  a_request_carried :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_up && (since_toggle_q < 3'(CarriedEnough)) |-> replay_req);

  // Keep pending credit returns between zero and the advertised amount
  a_req_pending_max :
  assert property (@(posedge clk) disable iff (!rst_n) return_req <= cfg_req_credits);
  a_snp_pending_max :
  assert property (@(posedge clk) disable iff (!rst_n) return_snp <= SnpAdvertised);
  a_rsp_pending_max :
  assert property (@(posedge clk) disable iff (!rst_n) return_rsp <= RspAdvertised);
  a_dat_pending_max :
  assert property (@(posedge clk) disable iff (!rst_n) return_dat <= DatAdvertised);
  a_req_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      !link_down && !start_s2 |->
      ({1'b0, return_req} + 9'(req_credit_free) + 9'(drop_req_s3) <= 9'd255) &&
      (!tx_return_take ||
       ({1'b0, return_req} + 9'(req_credit_free) + 9'(drop_req_s3) >= 9'(tx_return_req))));
  a_snp_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      !link_down && !start_s2 |->
      ({1'b0, return_snp} + 9'(snp_credit_free) + 9'(drop_snp_s3) <= 9'd255) &&
      (!tx_return_take ||
       ({1'b0, return_snp} + 9'(snp_credit_free) + 9'(drop_snp_s3) >= 9'(tx_return_snp))));
  a_rsp_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      !link_down && !start_s2 |->
      ({1'b0, return_rsp} + 9'(rsp_pop) + 9'(drop_rsp_s3) <= 9'd255) &&
      (!tx_return_take ||
       ({1'b0, return_rsp} + 9'(rsp_pop) + 9'(drop_rsp_s3) >= 9'(tx_return_rsp))));
  a_dat_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      !link_down && !start_s2 |->
      ({1'b0, return_dat} + 9'(dat_pop) + 9'(drop_dat_s3) <= 9'd255) &&
      (!tx_return_take ||
       ({1'b0, return_dat} + 9'(dat_pop) + 9'(drop_dat_s3) >= 9'(tx_return_dat))));
  // Return dropped credits only for an accepted malformed flit
  a_drop_malformed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (drop_req_s3 != 0) || (drop_snp_s3 != 0) || (drop_rsp_s3 != 0) || (drop_dat_s3 != 0) |->
      $past(accept_s2 && malformed_s2));
  a_free_up :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_credit_free || snp_credit_free |-> link_up || link_down);

  // Expect the sequence number after the acknowledge
  a_expected_follows_ack :
  assert property (@(posedge clk) disable iff (!rst_n) expected_q == ack_seq + 1'b1);
  a_wait_up_only :
  assert property (@(posedge clk) disable iff (!rst_n) waiting_q |-> link_up);
  a_start_from_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_s2 |-> link_enabled && !link_up && !link_down);

  // A disabled link takes in no flit and reports nothing
  a_disabled_ignores :
  assert property (@(posedge clk) disable iff (!rst_n) !link_enabled |=> !valid_s1);
  a_disabled_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !link_enabled |-> !link_up && !link_down && !init_seen && !peer_valid &&
      !peer_credit_valid && !replay_req && !stat_crc_error && !stat_seq_error &&
      !stat_peer_reset && !stat_proto_error && !req_valid && !snp_valid && !rsp_valid &&
      !dat_valid && (return_req == 0) && (return_snp == 0) && (return_rsp == 0) &&
      (return_dat == 0) && (ack_seq == '1) && !replay_epoch);
  a_line_remain_max :
  assert property (@(posedge clk) disable iff (!rst_n) line_remain_q <= 3'd4);

  // Account for every buffered entry exactly once
  a_req_fill_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_count == ReqCountW'(req_head_count) + ReqCountW'(req_read_pending) + req_stored +
      ReqCountW'(req_stage_valid));
  a_snp_fill_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_count == SnpCountW'(snp_head_count) + SnpCountW'(snp_read_pending) + snp_stored +
      SnpCountW'(snp_stage_valid));
  a_rsp_fill_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_count == RspCountW'(rsp_head_count) + RspCountW'(rsp_read_pending) + rsp_stored +
      RspCountW'(rsp_stage_valid));
  a_dat_fill_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      dat_count == DatCountW'(dat_head_count) + DatCountW'(dat_read_pending) + dat_stored +
      DatCountW'(dat_stage_valid));

  // Read only written entries and write only free ones
  a_rsp_read_stored :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_read_issue |-> rsp_stored != 0);
  a_dat_read_stored :
  assert property (@(posedge clk) disable iff (!rst_n) dat_read_issue |-> dat_stored != 0);
  a_rsp_write_room :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_stage_valid |-> rsp_stored < RspFull);
  a_dat_write_room :
  assert property (@(posedge clk) disable iff (!rst_n) dat_stage_valid |-> dat_stored < DatFull);

  // Load each output queue once a cycle and only into a free entry
  a_rsp_one_load :
  assert property (@(posedge clk) disable iff (!rst_n) !(rsp_read_pending && rsp_bypass));
  a_dat_one_load :
  assert property (@(posedge clk) disable iff (!rst_n) !(dat_read_pending && dat_bypass));
  a_rsp_load_room :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_head_load |-> rsp_head_left < 2'd2);
  a_dat_load_room :
  assert property (@(posedge clk) disable iff (!rst_n) dat_head_load |-> dat_head_left < 2'd2);
  a_rsp_head_max :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_head_count <= 2'd2);
  a_dat_head_max :
  assert property (@(posedge clk) disable iff (!rst_n) dat_head_count <= 2'd2);
  a_rsp_valid_head :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid == (rsp_head_count != 2'd0));
  a_dat_valid_head :
  assert property (@(posedge clk) disable iff (!rst_n) dat_valid == (dat_head_count != 2'd0));

  // Model the RSP messages that each buffered snoop must follow
  localparam integer SnpPtrW = $clog2(SNP_DEPTH);
  localparam integer OfferSlack = 2;

  logic [31:0] rsp_in_total_q;
  logic [31:0] rsp_out_total_q;
  logic [31:0] snp_after_q[SNP_DEPTH];
  logic [SnpPtrW-1:0] snp_write_q;
  logic [SnpPtrW-1:0] snp_read_q;
  logic [1:0] snp_late_q;
  logic [1:0] rsp_late_q;

  wire model_rsp_push = rsp_valid_s2 && !rsp_overflow;
  wire model_snp_push = snp_valid_s2 && !snp_overflow;
  wire model_snp_pop = snp_valid && snp_ready;
  wire snp_clear = snp_head_valid && (rsp_out_total_q >= snp_after_q[snp_read_q]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_in_total_q <= '0;
      rsp_out_total_q <= '0;
      snp_write_q <= '0;
      snp_read_q <= '0;
      snp_late_q <= '0;
      rsp_late_q <= '0;
    end else begin
      rsp_in_total_q <= rsp_in_total_q + 32'(model_rsp_push);
      rsp_out_total_q <= rsp_out_total_q + 32'(rsp_pop);
      if (model_snp_push) begin
        snp_after_q[snp_write_q] <= rsp_in_total_q + 32'(model_rsp_push);
        snp_write_q <= snp_write_q + 1'b1;
      end
      if (model_snp_pop) begin
        snp_read_q <= snp_read_q + 1'b1;
      end
      snp_late_q <= (snp_clear && !snp_valid) ? snp_late_q + 1'b1 : '0;
      rsp_late_q <= ((rsp_count != 0) && !rsp_valid) ? rsp_late_q + 1'b1 : '0;
    end
  end

  // Give a snoop only after every RSP message that arrived before it or in its flit
  a_snp_after_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) model_snp_pop |-> snp_clear);

  // Offer a cleared snoop, and a buffered RSP message, within two cycles
  a_snp_offered :
  assert property (@(posedge clk) disable iff (!rst_n) snp_late_q <= 2'(OfferSlack));
  a_rsp_offered :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_late_q <= 2'(OfferSlack));

  // Keep the oldest RSP tag within a buffer of snoops of the head snoop
  a_rsp_tag_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid |-> ($clog2(SNP_DEPTH) + 1)'(rsp_head_tag - snp_out_count) <= SnpFull);

endmodule

bind mcb_link_rx mcb_link_rx_sva #(
    .SEQ_W(SEQ_W),
    .SNP_CREDITS(SNP_CREDITS),
    .RSP_CREDITS(RSP_CREDITS),
    .DAT_CREDITS(DAT_CREDITS),
    .REQ_DEPTH(REQ_DEPTH),
    .SNP_DEPTH(SNP_DEPTH),
    .RSP_DEPTH(RSP_DEPTH),
    .DAT_DEPTH(DAT_DEPTH),
    .LOOP_W(LOOP_W)
) u_mcb_link_rx_sva (
    .*,
    .valid_s1(valid_s1),
    .snp_out_count(snp_out_count_q),
    .waiting_q(u_state.waiting_q),
    .expected_q(u_state.expected_q),
    .line_remain_q(u_unpack.line_remain_q),
    .req_head_count(u_req_buffer.head_count_q),
    .req_stage_valid(u_req_buffer.stage_valid_q),
    .req_stored(u_req_buffer.stored_q),
    .req_read_pending(u_req_buffer.read_pending_q),
    .snp_head_count(u_snp_buffer.head_count_q),
    .snp_stage_valid(u_snp_buffer.stage_valid_q),
    .snp_stored(u_snp_buffer.stored_q),
    .snp_read_pending(u_snp_buffer.read_pending_q),
    .rsp_head_count(u_rsp_buffer.head_count_q),
    .rsp_stage_valid(u_rsp_buffer.stage_valid_q),
    .rsp_stored(u_rsp_buffer.stored_q),
    .rsp_read_pending(u_rsp_buffer.read_pending_q),
    .rsp_read_issue(u_rsp_buffer.read_issue),
    .rsp_bypass(u_rsp_buffer.bypass),
    .rsp_head_load(u_rsp_buffer.head_load),
    .rsp_head_left(u_rsp_buffer.head_left),
    .dat_head_count(u_dat_buffer.head_count_q),
    .dat_stage_valid(u_dat_buffer.stage_valid_q),
    .dat_stored(u_dat_buffer.stored_q),
    .dat_read_pending(u_dat_buffer.read_pending_q),
    .dat_read_issue(u_dat_buffer.read_issue),
    .dat_bypass(u_dat_buffer.bypass),
    .dat_head_load(u_dat_buffer.head_load),
    .dat_head_left(u_dat_buffer.head_left)
);
