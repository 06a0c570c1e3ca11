// Link pair testbench top

module mcb_link_pair_tb #(
    parameter integer SEQ_W = 8
) (
    input wire clk,
    input wire a_rst_n,
    input wire a_cfg_link_enable,
    input wire [7:0] a_cfg_req_credits,
    input wire [15:0] a_cfg_replay_timer,
    input wire [7:0] a_cfg_replay_limit,
    input wire a_tx_req_valid,
    output wire a_tx_req_ready,
    input wire [127:0] a_tx_req_hdr,
    input wire [511:0] a_tx_req_data,
    input wire a_tx_snp_valid,
    output wire a_tx_snp_ready,
    input wire [127:0] a_tx_snp_hdr,
    input wire a_tx_rsp_valid,
    output wire a_tx_rsp_ready,
    input wire [127:0] a_tx_rsp_hdr,
    input wire a_tx_dat_valid,
    output wire a_tx_dat_ready,
    input wire [127:0] a_tx_dat_hdr,
    input wire [511:0] a_tx_dat_data,
    output wire a_rx_req_valid,
    input wire a_rx_req_ready,
    output wire [127:0] a_rx_req_hdr,
    output wire [511:0] a_rx_req_data,
    output wire a_rx_snp_valid,
    input wire a_rx_snp_ready,
    output wire [127:0] a_rx_snp_hdr,
    output wire a_rx_rsp_valid,
    input wire a_rx_rsp_ready,
    output wire [127:0] a_rx_rsp_hdr,
    output wire a_rx_dat_valid,
    input wire a_rx_dat_ready,
    output wire [127:0] a_rx_dat_hdr,
    output wire [511:0] a_rx_dat_data,
    input wire a_req_credit_free,
    input wire a_snp_credit_free,
    output wire a_phy_tx_valid,
    output wire [575:0] a_phy_tx_flit,
    input wire a_phy_rx_valid,
    input wire [575:0] a_phy_rx_flit,
    output wire a_link_enabled,
    output wire a_link_up,
    output wire a_link_down,
    output wire a_init_seen,
    output wire a_replay_req,
    output wire a_stat_crc_error,
    output wire a_stat_seq_error,
    output wire a_stat_peer_reset,
    output wire a_stat_replay,
    output wire a_stat_replay_timeout,
    output wire a_stat_credit_error,
    output wire a_replay_limit_hit,
    output wire [SEQ_W-1:0] a_ack_seq,
    output wire [10:0] a_status,
    input wire b_rst_n,
    input wire b_cfg_link_enable,
    input wire [7:0] b_cfg_req_credits,
    input wire [15:0] b_cfg_replay_timer,
    input wire [7:0] b_cfg_replay_limit,
    input wire b_tx_req_valid,
    output wire b_tx_req_ready,
    input wire [127:0] b_tx_req_hdr,
    input wire [511:0] b_tx_req_data,
    input wire b_tx_snp_valid,
    output wire b_tx_snp_ready,
    input wire [127:0] b_tx_snp_hdr,
    input wire b_tx_rsp_valid,
    output wire b_tx_rsp_ready,
    input wire [127:0] b_tx_rsp_hdr,
    input wire b_tx_dat_valid,
    output wire b_tx_dat_ready,
    input wire [127:0] b_tx_dat_hdr,
    input wire [511:0] b_tx_dat_data,
    output wire b_rx_req_valid,
    input wire b_rx_req_ready,
    output wire [127:0] b_rx_req_hdr,
    output wire [511:0] b_rx_req_data,
    output wire b_rx_snp_valid,
    input wire b_rx_snp_ready,
    output wire [127:0] b_rx_snp_hdr,
    output wire b_rx_rsp_valid,
    input wire b_rx_rsp_ready,
    output wire [127:0] b_rx_rsp_hdr,
    output wire b_rx_dat_valid,
    input wire b_rx_dat_ready,
    output wire [127:0] b_rx_dat_hdr,
    output wire [511:0] b_rx_dat_data,
    input wire b_req_credit_free,
    input wire b_snp_credit_free,
    output wire b_phy_tx_valid,
    output wire [575:0] b_phy_tx_flit,
    input wire b_phy_rx_valid,
    input wire [575:0] b_phy_rx_flit,
    output wire b_link_enabled,
    output wire b_link_up,
    output wire b_link_down,
    output wire b_init_seen,
    output wire b_replay_req,
    output wire b_stat_crc_error,
    output wire b_stat_seq_error,
    output wire b_stat_peer_reset,
    output wire b_stat_replay,
    output wire b_stat_replay_timeout,
    output wire b_stat_credit_error,
    output wire b_replay_limit_hit,
    output wire [SEQ_W-1:0] b_ack_seq,
    output wire [10:0] b_status,
    input wire order_unchecked
);

  // Side A link
  wire a_stat_proto_error;

  mcb_link #(
      .SEQ_W(SEQ_W)
  ) a_link (
      .clk(clk),
      .rst_n(a_rst_n),
      .tx_req_valid(a_tx_req_valid),
      .tx_req_ready(a_tx_req_ready),
      .tx_req_hdr(a_tx_req_hdr),
      .tx_req_data(a_tx_req_data),
      .tx_snp_valid(a_tx_snp_valid),
      .tx_snp_ready(a_tx_snp_ready),
      .tx_snp_hdr(a_tx_snp_hdr),
      .tx_rsp_valid(a_tx_rsp_valid),
      .tx_rsp_ready(a_tx_rsp_ready),
      .tx_rsp_hdr(a_tx_rsp_hdr),
      .tx_dat_valid(a_tx_dat_valid),
      .tx_dat_ready(a_tx_dat_ready),
      .tx_dat_hdr(a_tx_dat_hdr),
      .tx_dat_data(a_tx_dat_data),
      .rx_req_valid(a_rx_req_valid),
      .rx_req_ready(a_rx_req_ready),
      .rx_req_hdr(a_rx_req_hdr),
      .rx_req_data(a_rx_req_data),
      .rx_snp_valid(a_rx_snp_valid),
      .rx_snp_ready(a_rx_snp_ready),
      .rx_snp_hdr(a_rx_snp_hdr),
      .rx_rsp_valid(a_rx_rsp_valid),
      .rx_rsp_ready(a_rx_rsp_ready),
      .rx_rsp_hdr(a_rx_rsp_hdr),
      .rx_dat_valid(a_rx_dat_valid),
      .rx_dat_ready(a_rx_dat_ready),
      .rx_dat_hdr(a_rx_dat_hdr),
      .rx_dat_data(a_rx_dat_data),
      .req_credit_free(a_req_credit_free),
      .snp_credit_free(a_snp_credit_free),
      .cfg_link_enable(a_cfg_link_enable),
      .cfg_req_credits(a_cfg_req_credits),
      .cfg_replay_timer(a_cfg_replay_timer),
      .cfg_replay_limit(a_cfg_replay_limit),
      .phy_tx_valid(a_phy_tx_valid),
      .phy_tx_flit(a_phy_tx_flit),
      .phy_rx_valid(a_phy_rx_valid),
      .phy_rx_flit(a_phy_rx_flit),
      .link_enabled(a_link_enabled),
      .link_up(a_link_up),
      .link_down(a_link_down),
      .init_seen(a_init_seen),
      .ack_seq(a_ack_seq),
      .replay_req(a_replay_req),
      .replay_limit_hit(a_replay_limit_hit),
      .stat_crc_error(a_stat_crc_error),
      .stat_seq_error(a_stat_seq_error),
      .stat_peer_reset(a_stat_peer_reset),
      .stat_proto_error(a_stat_proto_error),
      .stat_replay(a_stat_replay),
      .stat_replay_timeout(a_stat_replay_timeout),
      .stat_credit_error(a_stat_credit_error)
  );

  // Side A status word for the monitor
  assign a_status = {
    a_stat_proto_error,
    a_stat_credit_error,
    a_stat_replay_timeout,
    a_stat_replay,
    a_stat_peer_reset,
    a_stat_seq_error,
    a_stat_crc_error,
    a_replay_limit_hit,
    a_replay_req,
    a_link_down,
    a_link_up
  };

  // Side B link
  wire b_stat_proto_error;

  mcb_link #(
      .SEQ_W(SEQ_W)
  ) b_link (
      .clk(clk),
      .rst_n(b_rst_n),
      .tx_req_valid(b_tx_req_valid),
      .tx_req_ready(b_tx_req_ready),
      .tx_req_hdr(b_tx_req_hdr),
      .tx_req_data(b_tx_req_data),
      .tx_snp_valid(b_tx_snp_valid),
      .tx_snp_ready(b_tx_snp_ready),
      .tx_snp_hdr(b_tx_snp_hdr),
      .tx_rsp_valid(b_tx_rsp_valid),
      .tx_rsp_ready(b_tx_rsp_ready),
      .tx_rsp_hdr(b_tx_rsp_hdr),
      .tx_dat_valid(b_tx_dat_valid),
      .tx_dat_ready(b_tx_dat_ready),
      .tx_dat_hdr(b_tx_dat_hdr),
      .tx_dat_data(b_tx_dat_data),
      .rx_req_valid(b_rx_req_valid),
      .rx_req_ready(b_rx_req_ready),
      .rx_req_hdr(b_rx_req_hdr),
      .rx_req_data(b_rx_req_data),
      .rx_snp_valid(b_rx_snp_valid),
      .rx_snp_ready(b_rx_snp_ready),
      .rx_snp_hdr(b_rx_snp_hdr),
      .rx_rsp_valid(b_rx_rsp_valid),
      .rx_rsp_ready(b_rx_rsp_ready),
      .rx_rsp_hdr(b_rx_rsp_hdr),
      .rx_dat_valid(b_rx_dat_valid),
      .rx_dat_ready(b_rx_dat_ready),
      .rx_dat_hdr(b_rx_dat_hdr),
      .rx_dat_data(b_rx_dat_data),
      .req_credit_free(b_req_credit_free),
      .snp_credit_free(b_snp_credit_free),
      .cfg_link_enable(b_cfg_link_enable),
      .cfg_req_credits(b_cfg_req_credits),
      .cfg_replay_timer(b_cfg_replay_timer),
      .cfg_replay_limit(b_cfg_replay_limit),
      .phy_tx_valid(b_phy_tx_valid),
      .phy_tx_flit(b_phy_tx_flit),
      .phy_rx_valid(b_phy_rx_valid),
      .phy_rx_flit(b_phy_rx_flit),
      .link_enabled(b_link_enabled),
      .link_up(b_link_up),
      .link_down(b_link_down),
      .init_seen(b_init_seen),
      .ack_seq(b_ack_seq),
      .replay_req(b_replay_req),
      .replay_limit_hit(b_replay_limit_hit),
      .stat_crc_error(b_stat_crc_error),
      .stat_seq_error(b_stat_seq_error),
      .stat_peer_reset(b_stat_peer_reset),
      .stat_proto_error(b_stat_proto_error),
      .stat_replay(b_stat_replay),
      .stat_replay_timeout(b_stat_replay_timeout),
      .stat_credit_error(b_stat_credit_error)
  );

  // Side B status word for the monitor
  assign b_status = {
    b_stat_proto_error,
    b_stat_credit_error,
    b_stat_replay_timeout,
    b_stat_replay,
    b_stat_peer_reset,
    b_stat_seq_error,
    b_stat_crc_error,
    b_replay_limit_hit,
    b_replay_req,
    b_link_down,
    b_link_up
  };

  // End-to-end order checks
  // A direction goes stale when its sender is reset while the receiver is up or down. Its deliveries
  // are not compared until the receiver has been reset too, because they may come from before the
  // sender's reset. Tests that alter flits on the wire raise order_unchecked.
  localparam integer Directions = 2;
  localparam integer Classes = 4;
  localparam integer MsgW = 640;
  localparam integer KeepW = 34;
  localparam logic [SEQ_W-1:0] Window = SEQ_W'(1 << (SEQ_W - 1));

  wire [Directions-1:0] sender_running = {b_rst_n, a_rst_n};
  wire [Directions-1:0] sender_up = {b_link_up && !b_link_down, a_link_up && !a_link_down};
  wire [Directions-1:0] sender_down = {b_link_down, a_link_down};
  wire [Directions-1:0] receiver_up = {a_link_up && !a_link_down, b_link_up && !b_link_down};
  wire [Directions-1:0] receiver_fresh = {!a_link_up && !a_link_down, !b_link_up && !b_link_down};
  wire [Directions-1:0][SEQ_W-1:0] receiver_ack = {a_ack_seq, b_ack_seq};
  wire [Directions-1:0] sender_valid = {b_phy_tx_valid, a_phy_tx_valid};
  wire [Directions-1:0][31:0] sender_ctrl = {b_phy_tx_flit[31:0], a_phy_tx_flit[31:0]};

  wire [Directions-1:0][Classes-1:0] offer_taken = {
    b_tx_dat_valid && b_tx_dat_ready,
    b_tx_rsp_valid && b_tx_rsp_ready,
    b_tx_snp_valid && b_tx_snp_ready,
    b_tx_req_valid && b_tx_req_ready,
    a_tx_dat_valid && a_tx_dat_ready,
    a_tx_rsp_valid && a_tx_rsp_ready,
    a_tx_snp_valid && a_tx_snp_ready,
    a_tx_req_valid && a_tx_req_ready
  };
  wire [Directions-1:0][Classes-1:0] delivered = {
    a_rx_dat_valid && a_rx_dat_ready,
    a_rx_rsp_valid && a_rx_rsp_ready,
    a_rx_snp_valid && a_rx_snp_ready,
    a_rx_req_valid && a_rx_req_ready,
    b_rx_dat_valid && b_rx_dat_ready,
    b_rx_rsp_valid && b_rx_rsp_ready,
    b_rx_snp_valid && b_rx_snp_ready,
    b_rx_req_valid && b_rx_req_ready
  };

  // Keep the fields the receiver delivers: a line only with WriteBack and DAT, and the low
  // header fields of RSP and DAT
  function automatic logic [MsgW-1:0] message(input int cls, input logic [127:0] hdr,
                                              input logic [511:0] data);
    logic line;
    line = (cls == 3) || ((cls == 0) && (hdr[4:0] == 5'd4));
    if (cls >= 2) hdr = {{(128 - KeepW) {1'b0}}, hdr[KeepW-1:0]};
    return {line ? data : 512'd0, hdr};
  endfunction

  wire [Directions-1:0][Classes-1:0][MsgW-1:0] offer_message = {
    message(3, b_tx_dat_hdr, b_tx_dat_data),
    message(2, b_tx_rsp_hdr, 512'd0),
    message(1, b_tx_snp_hdr, 512'd0),
    message(0, b_tx_req_hdr, b_tx_req_data),
    message(3, a_tx_dat_hdr, a_tx_dat_data),
    message(2, a_tx_rsp_hdr, 512'd0),
    message(1, a_tx_snp_hdr, 512'd0),
    message(0, a_tx_req_hdr, a_tx_req_data)
  };
  wire [Directions-1:0][Classes-1:0][MsgW-1:0] delivered_message = {
    message(3, a_rx_dat_hdr, a_rx_dat_data),
    message(2, a_rx_rsp_hdr, 512'd0),
    message(1, a_rx_snp_hdr, 512'd0),
    message(0, a_rx_req_hdr, a_rx_req_data),
    message(3, b_rx_dat_hdr, b_rx_dat_data),
    message(2, b_rx_rsp_hdr, 512'd0),
    message(1, b_rx_snp_hdr, 512'd0),
    message(0, b_rx_req_hdr, b_rx_req_data)
  };

  logic [Directions-1:0] stale = '0;
  logic [Directions-1:0][SEQ_W-1:0] wire_next;
  wire [Directions-1:0] armed = sender_running & ~stale;

  // Mark a direction stale when its sender alone is reset
  always_ff @(posedge clk) begin
    for (int direction = 0; direction < Directions; direction++) begin
      if (receiver_fresh[direction]) begin
        stale[direction] <= 1'b0;
      end else if (!sender_running[direction]) begin
        stale[direction] <= 1'b1;
      end
    end
  end

  // Follow the newest sequence number each sender has put on the wire
  always_ff @(posedge clk) begin
    for (int direction = 0; direction < Directions; direction++) begin
      if (!armed[direction]) begin
        wire_next[direction] <= '0;
      end else if (sender_valid[direction] && (sender_ctrl[direction][29:28] == 2'd1) &&
                   (sender_ctrl[direction][SEQ_W-1:0] == wire_next[direction])) begin
        wire_next[direction] <= wire_next[direction] + 1'b1;
      end
    end
  end

  // Compare every delivered message with the oldest offered one of its class
  for (genvar direction = 0; direction < Directions; direction++) begin : g_order
    for (genvar cls = 0; cls < Classes; cls++) begin : g_class
      logic [MsgW-1:0] sent[$];
      logic order_ok = 1'b1;
      logic order_checked = 1'b0;

      always_ff @(posedge clk) begin
        order_ok <= 1'b1;
        order_checked <= 1'b0;
        if (!sender_running[direction] || order_unchecked) begin
          sent.delete();
        end else begin
          if (delivered[direction][cls] && !stale[direction]) begin
            order_checked <= 1'b1;
            order_ok <= (sent.size() != 0) && (sent[0] == delivered_message[direction][cls]);
            if (sent.size() != 0) void'(sent.pop_front());
          end
          if (offer_taken[direction][cls] && !sender_down[direction]) begin
            sent.push_back(offer_message[direction][cls]);
          end
        end
      end

      // Every delivered message is the next one offered in its class
      a_in_order :
      assert property (@(posedge clk) order_checked |-> order_ok);
    end

    // The receiver acknowledges only flits the sender has sent, at most a window behind the newest
    a_ack_sent :
    assert property (@(posedge clk)
        armed[direction] && !order_unchecked && sender_up[direction] && receiver_up[direction] |->
        SEQ_W'(wire_next[direction] - 1'b1 - receiver_ack[direction]) <= Window);
  end

endmodule
