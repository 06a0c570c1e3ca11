// Link transmit checker

// Properties are disabled during the asynchronous reset on purpose
/* verilator lint_off SYNCASYNCNET */
module mcb_link_tx_sva #(
    parameter integer SEQ_W           = 8,
    parameter integer REQ_CREDITS_MAX = 128,
    parameter integer SNP_CREDITS     = 64,
    parameter integer RSP_CREDITS     = 128,
    parameter integer DAT_CREDITS     = 128,
    parameter integer QUEUE_DEPTH     = 4,
    parameter integer STORE_W         = 556,
    parameter integer CREDIT_W        = 8
) (
    input logic clk,
    input logic rst_n,

    input logic rx_link_enabled,
    input logic rx_link_up,
    input logic rx_link_down,
    input logic rx_init_seen,

    // Class handshakes
    input logic req_ready,
    input logic snp_valid,
    input logic snp_ready,
    input logic rsp_valid,
    input logic rsp_ready,
    input logic dat_ready,

    // Peer feedback
    input logic rx_peer_valid,
    input logic rx_peer_replay_req,
    input logic rx_peer_replay_epoch,

    // Queues
    input logic [QUEUE_DEPTH*($clog2(QUEUE_DEPTH)+1)-1:0] order_wait,
    input logic [$clog2(QUEUE_DEPTH):0] req_count,
    input logic [$clog2(QUEUE_DEPTH):0] snp_count,
    input logic [$clog2(QUEUE_DEPTH):0] rsp_count,
    input logic [$clog2(QUEUE_DEPTH):0] dat_count,

    // Credits
    input logic [CREDIT_W-1:0] req_credit_count,
    input logic [CREDIT_W-1:0] snp_credit_count,
    input logic [CREDIT_W-1:0] rsp_credit_count,
    input logic [CREDIT_W-1:0] dat_credit_count,
    input logic                req_take,
    input logic                snp_take,
    input logic                rsp_take,
    input logic                dat_take,

    // Returns
    input logic [7:0] rx_return_req,
    input logic [7:0] rx_return_snp,
    input logic [7:0] rx_return_rsp,
    input logic [7:0] rx_return_dat,
    input logic       tx_return_take,
    input logic [2:0] tx_return_req,
    input logic [2:0] tx_return_snp,
    input logic [2:0] tx_return_rsp,
    input logic [2:0] tx_return_dat,

    // Sequence window and replay buffer
    input logic               seq_alloc,
    input logic [  SEQ_W-1:0] seq_next,
    input logic [  SEQ_W-1:0] peer_ack,
    input logic               store_valid,
    input logic [  SEQ_W-1:0] store_seq,
    input logic [STORE_W-1:0] store_data,
    input logic               ram_write_store,
    input logic               ram_write_held,
    input logic               ram_read,
    input logic               store_defer,
    input logic               held_valid,
    input logic               replay_active,
    input logic               epoch_served,
    input logic               replay_start,
    input logic               timer_expired,
    input logic               link_active,
    input logic               flit_send_s2,
    input logic               replay_send_s2,

    // PHY
    input logic         phy_tx_valid,
    input logic [575:0] phy_tx_flit
);

  localparam integer Depth = 1 << (SEQ_W - 1);
  localparam logic [SEQ_W-1:0] Window = SEQ_W'(Depth);
  localparam logic [31:0] CrcPoly = 32'hEDB88320;

  // Bitwise reflected CRC-32 over the 68 body bytes, as zlib computes it
  function automatic logic [31:0] body_crc(input logic [543:0] body);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < 544; i++) begin
      if (crc[0] ^ body[i]) crc = (crc >> 1) ^ CrcPoly;
      else crc = crc >> 1;
    end
    return ~crc;
  endfunction

  wire [31:0] ctrl = phy_tx_flit[31:0];
  wire [1:0] kind = ctrl[29:28];
  wire [SEQ_W-1:0] out_seq = ctrl[SEQ_W-1:0];
  wire [SEQ_W-1:0] outstanding = seq_next - peer_ack - 1'b1;

  // Shadow of every stored flit
  logic [STORE_W-1:0] shadow[Depth];
  logic [SEQ_W-1:0] last_store_seq;
  logic last_store_known;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_store_known <= 1'b0;
      last_store_seq   <= '0;
    end else if (store_valid) begin
      shadow[store_seq[SEQ_W-2:0]] <= store_data;
      last_store_known <= 1'b1;
      last_store_seq <= store_seq;
    end
  end

  // The stored slot CRC part is covered by the CRC check of the whole flit
  /* verilator lint_off UNUSEDSIGNAL */
  wire [STORE_W-1:0] out_shadow = shadow[out_seq[SEQ_W-2:0]];
  /* verilator lint_on UNUSEDSIGNAL */

  // Credits stay within their ceilings and are spent only when held
  a_req_credit_ceiling :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(req_credit_count) <= REQ_CREDITS_MAX);
  a_snp_credit_ceiling :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(snp_credit_count) <= SNP_CREDITS);
  a_rsp_credit_ceiling :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(rsp_credit_count) <= RSP_CREDITS);
  a_dat_credit_ceiling :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(dat_credit_count) <= DAT_CREDITS);
  a_req_needs_credit :
  assert property (@(posedge clk) disable iff (!rst_n) req_take |-> req_credit_count != 0);
  a_snp_needs_credit :
  assert property (@(posedge clk) disable iff (!rst_n) snp_take |-> snp_credit_count != 0);
  a_rsp_needs_credit :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_take |-> rsp_credit_count != 0);
  a_dat_needs_credit :
  assert property (@(posedge clk) disable iff (!rst_n) dat_take |-> dat_credit_count != 0);

  // Taken returns never pass what the receiver holds
  a_return_within_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_return_take |-> (8'(tx_return_req) <= rx_return_req) &&
      (8'(tx_return_snp) <= rx_return_snp) && (8'(tx_return_rsp) <= rx_return_rsp) &&
      (8'(tx_return_dat) <= rx_return_dat));

  // Queues never pass their depth
  a_queue_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(req_count) <= QUEUE_DEPTH) && (32'(snp_count) <= QUEUE_DEPTH) &&
      (32'(rsp_count) <= QUEUE_DEPTH) && (32'(dat_count) <= QUEUE_DEPTH));

  // Window and sequence numbers
  a_window :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= Window);
  a_alloc_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) seq_alloc |-> outstanding < Window);
  a_seq_step :
  assert property (@(posedge clk) disable iff (!rst_n) seq_alloc |=> seq_next == $past(
      seq_next
  ) + 1'b1);
  a_seq_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !seq_alloc |=> seq_next == $past(seq_next));
  a_store_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_valid && last_store_known |-> store_seq == last_store_seq + 1'b1);

  // The single RAM port and the output source are never shared
  a_ram_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ram_write_store && ram_write_held) && !((ram_write_store || ram_write_held) && ram_read));
  a_held_free :
  assert property (@(posedge clk) disable iff (!rst_n) store_defer |-> !held_valid);
  a_held_in_replay :
  assert property (@(posedge clk) disable iff (!rst_n) held_valid |-> replay_active);
  a_store_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_valid |-> ram_write_store || store_defer);
  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(flit_send_s2 && replay_send_s2));

  // Every sequenced flit sent is one of the last window allocated and equals its stored copy
  a_sent_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      phy_tx_valid && kind == 2'd1 |-> SEQ_W'(seq_next - 1'b1 - out_seq) < Window);
  a_sent_equals_stored :
  assert property (@(posedge clk) disable iff (!rst_n)
      phy_tx_valid && kind == 2'd1 |->
      (phy_tx_flit[543:32] == out_shadow[511:0]) && (ctrl[27:16] == out_shadow[555:544]));

  // Flit CRC and link states
  a_flit_crc :
  assert property (@(posedge clk) disable iff (!rst_n)
      phy_tx_valid |-> phy_tx_flit[575:544] == body_crc(
      phy_tx_flit[543:0]
  ));
  a_valid_out_of_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> phy_tx_valid);
  a_init_flit :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_link_enabled && !rx_link_up && !rx_link_down |=>
      (ctrl == {1'b0, $past(
      rx_init_seen
  ), 2'd2, 28'd0}) && (phy_tx_flit[543:32] == '0));
  a_down_flit :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_link_down |=> (ctrl == 32'd0) && (phy_tx_flit[543:32] == '0));
  a_disabled_flit :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rx_link_enabled |=> (ctrl == 32'd0) && (phy_tx_flit[543:32] == '0));
  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      phy_tx_valid && kind == 2'd0 |-> (ctrl[27:0] & 28'hFF_F00FF) == 28'd0 &&
      phy_tx_flit[543:32] == '0);

  // A disabled link refuses every class message and has nothing in flight
  a_disabled_refuses :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rx_link_enabled |-> !req_ready && !snp_ready && !rsp_ready && !dat_ready);
  a_disabled_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rx_link_enabled |-> (req_count == 0) && (snp_count == 0) && (rsp_count == 0) &&
      (dat_count == 0) && !seq_alloc && !tx_return_take && (seq_next == 0));
  a_disabled_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rx_link_enabled |-> !rx_link_up && !rx_link_down && !rx_init_seen);
  a_enabled_sticks :
  assert property (@(posedge clk) disable iff (!rst_n) rx_link_enabled |=> rx_link_enabled);

  // Every good peer flit sets the served epoch, and only a new epoch with the request replays
  wire peer_seen = rx_peer_valid && link_active;

  a_epoch_follows_peer :
  assert property (@(posedge clk) disable iff (!rst_n) peer_seen |=> epoch_served == $past(
      rx_peer_replay_epoch
  ));
  a_epoch_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !peer_seen |=> $stable(epoch_served));
  a_request_replays :
  assert property (@(posedge clk) disable iff (!rst_n)
      peer_seen && rx_peer_replay_req && (rx_peer_replay_epoch != epoch_served) |-> replay_start);
  a_replay_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_start |-> timer_expired ||
      (peer_seen && rx_peer_replay_req && (rx_peer_replay_epoch != epoch_served)));

  // Snoop order behind RSP messages
  // Each accepted snoop keeps the count of RSP messages accepted up to and including its own
  // cycle. A link that goes down drops every queued message, so the model restarts empty.
  localparam integer SnoopSlots = QUEUE_DEPTH + 1;

  logic [31:0] rsp_in_total;
  logic [31:0] rsp_out_total;
  logic [31:0] snoop_tag[SnoopSlots];
  logic [$clog2(SnoopSlots):0] snoop_held;

  wire rsp_accept = rsp_valid && rsp_ready;
  wire snp_accept = snp_valid && snp_ready;
  wire [31:0] rsp_in_now = rsp_in_total + 32'(rsp_accept);
  wire [31:0] rsp_out_now = rsp_out_total + 32'(rsp_take);
  wire [31:0] head_tag = (snoop_held != 0) ? snoop_tag[0] : rsp_in_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_in_total  <= '0;
      rsp_out_total <= '0;
      snoop_held    <= '0;
    end else if (rx_link_down) begin
      rsp_in_total  <= rsp_in_now;
      rsp_out_total <= rsp_in_now;
      snoop_held    <= '0;
    end else begin
      logic [$clog2(SnoopSlots):0] held;
      rsp_in_total  <= rsp_in_now;
      rsp_out_total <= rsp_out_now;
      held = snoop_held;
      if (snp_take && held != 0) begin
        for (int i = 0; i < SnoopSlots - 1; i++) snoop_tag[i] <= snoop_tag[i+1];
        held = held - 1'b1;
      end
      if (snp_accept && !(snp_take && snoop_held == 0)) begin
        snoop_tag[$clog2(SnoopSlots)'(held)] <= rsp_in_now;
        held = held + 1'b1;
      end
      snoop_held <= held;
    end
  end

  a_snoop_behind_rsp :
  assert property (@(posedge clk) disable iff (!rst_n || rx_link_down)
      snp_take |-> rsp_out_now >= head_tag);
  // Wait counts stay within the RSP queue and grow with age
  localparam integer WaitW = $clog2(QUEUE_DEPTH) + 1;

  for (genvar e = 0; e < QUEUE_DEPTH; e++) begin : g_order_wait
    wire [WaitW-1:0] wait_count = order_wait[e*WaitW+:WaitW];

    a_wait_within_rsp :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(snp_count) > e |-> wait_count <= rsp_count);
    a_wait_empty_zero :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(snp_count) <= e |-> wait_count == 0);
    if (e > 0) begin : g_older
      a_wait_by_age :
      assert property (@(posedge clk) disable iff (!rst_n)
          32'(snp_count) > e |-> order_wait[(e-1)*WaitW+:WaitW] <= wait_count);
    end
  end

  a_snoop_model_room :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(snoop_held) <= QUEUE_DEPTH);

endmodule

bind mcb_link_tx mcb_link_tx_sva #(
    .SEQ_W          (SEQ_W),
    .REQ_CREDITS_MAX(REQ_CREDITS_MAX),
    .SNP_CREDITS    (SNP_CREDITS),
    .RSP_CREDITS    (RSP_CREDITS),
    .DAT_CREDITS    (DAT_CREDITS),
    .QUEUE_DEPTH    (QUEUE_DEPTH),
    .STORE_W        (StoreW),
    .CREDIT_W       (8)
) u_sva (
    .clk                 (clk),
    .rst_n               (rst_n),
    .rx_link_enabled     (rx_link_enabled),
    .rx_link_up          (rx_link_up),
    .rx_link_down        (rx_link_down),
    .rx_init_seen        (rx_init_seen),
    .req_ready           (req_ready),
    .snp_valid           (snp_valid),
    .snp_ready           (snp_ready),
    .rsp_valid           (rsp_valid),
    .rsp_ready           (rsp_ready),
    .dat_ready           (dat_ready),
    .rx_peer_valid       (rx_peer_valid),
    .rx_peer_replay_req  (rx_peer_replay_req),
    .rx_peer_replay_epoch(rx_peer_replay_epoch),
    .order_wait          (u_order.wait_q),
    .req_count           (req_count),
    .snp_count           (snp_count),
    .rsp_count           (rsp_count),
    .dat_count           (dat_count),
    .req_credit_count    (8'(req_credit_count)),
    .snp_credit_count    (8'(snp_credit_count)),
    .rsp_credit_count    (8'(rsp_credit_count)),
    .dat_credit_count    (8'(dat_credit_count)),
    .req_take            (req_take),
    .snp_take            (snp_take),
    .rsp_take            (rsp_take),
    .dat_take            (dat_take),
    .rx_return_req       (rx_return_req),
    .rx_return_snp       (rx_return_snp),
    .rx_return_rsp       (rx_return_rsp),
    .rx_return_dat       (rx_return_dat),
    .tx_return_take      (tx_return_take),
    .tx_return_req       (tx_return_req),
    .tx_return_snp       (tx_return_snp),
    .tx_return_rsp       (tx_return_rsp),
    .tx_return_dat       (tx_return_dat),
    .seq_alloc           (seq_alloc),
    .seq_next            (seq_next),
    .peer_ack            (u_replay.peer_ack_q),
    .store_valid         (store_valid),
    .store_seq           (store_seq),
    .store_data          (store_data),
    .ram_write_store     (u_replay.ram_write_store),
    .ram_write_held      (u_replay.ram_write_held),
    .ram_read            (u_replay.ram_read),
    .store_defer         (u_replay.store_defer),
    .held_valid          (u_replay.held_valid_q),
    .replay_active       (u_replay.replay_active_q),
    .epoch_served        (u_replay.epoch_served_q),
    .replay_start        (u_replay.replay_start),
    .timer_expired       (u_replay.timer_expired),
    .link_active         (link_active),
    .flit_send_s2        (flit_send_s2),
    .replay_send_s2      (replay_send_s2),
    .phy_tx_valid        (phy_tx_valid),
    .phy_tx_flit         (phy_tx_flit)
);
