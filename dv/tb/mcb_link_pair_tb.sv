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
    output wire [10:0] b_status
);

  // Side A link state between rx and tx
  wire a_link_enabled_w;
  wire a_link_up_w;
  wire a_link_down_w;
  wire a_init_seen_w;
  wire [SEQ_W-1:0] a_ack_seq_w;
  wire a_replay_req_w;
  wire a_replay_epoch_w;
  wire a_peer_valid_w;
  wire [SEQ_W-1:0] a_peer_ack_w;
  wire a_peer_replay_req_w;
  wire a_peer_replay_epoch_w;
  wire a_peer_credit_valid_w;
  wire [11:0] a_peer_credit_w;
  wire [7:0] a_return_req_w;
  wire [7:0] a_return_snp_w;
  wire [7:0] a_return_rsp_w;
  wire [7:0] a_return_dat_w;
  wire a_tx_return_take_w;
  wire [2:0] a_tx_return_req_w;
  wire [2:0] a_tx_return_snp_w;
  wire [2:0] a_tx_return_rsp_w;
  wire [2:0] a_tx_return_dat_w;
  wire a_tx_replay_limit_hit_w;
  wire a_stat_proto_error;

  // Side B link state between rx and tx
  wire b_link_enabled_w;
  wire b_link_up_w;
  wire b_link_down_w;
  wire b_init_seen_w;
  wire [SEQ_W-1:0] b_ack_seq_w;
  wire b_replay_req_w;
  wire b_replay_epoch_w;
  wire b_peer_valid_w;
  wire [SEQ_W-1:0] b_peer_ack_w;
  wire b_peer_replay_req_w;
  wire b_peer_replay_epoch_w;
  wire b_peer_credit_valid_w;
  wire [11:0] b_peer_credit_w;
  wire [7:0] b_return_req_w;
  wire [7:0] b_return_snp_w;
  wire [7:0] b_return_rsp_w;
  wire [7:0] b_return_dat_w;
  wire b_tx_return_take_w;
  wire [2:0] b_tx_return_req_w;
  wire [2:0] b_tx_return_snp_w;
  wire [2:0] b_tx_return_rsp_w;
  wire [2:0] b_tx_return_dat_w;
  wire b_tx_replay_limit_hit_w;
  wire b_stat_proto_error;

  // Side A transmitter
  mcb_link_tx #(
      .SEQ_W(SEQ_W)
  ) a_tx (
      .clk(clk),
      .rst_n(a_rst_n),
      .req_valid(a_tx_req_valid),
      .req_ready(a_tx_req_ready),
      .req_hdr(a_tx_req_hdr),
      .req_data(a_tx_req_data),
      .snp_valid(a_tx_snp_valid),
      .snp_ready(a_tx_snp_ready),
      .snp_hdr(a_tx_snp_hdr),
      .rsp_valid(a_tx_rsp_valid),
      .rsp_ready(a_tx_rsp_ready),
      .rsp_hdr(a_tx_rsp_hdr),
      .dat_valid(a_tx_dat_valid),
      .dat_ready(a_tx_dat_ready),
      .dat_hdr(a_tx_dat_hdr),
      .dat_data(a_tx_dat_data),
      .rx_link_enabled(a_link_enabled_w),
      .rx_link_up(a_link_up_w),
      .rx_link_down(a_link_down_w),
      .rx_init_seen(a_init_seen_w),
      .rx_ack_seq(a_ack_seq_w),
      .rx_replay_req(a_replay_req_w),
      .rx_replay_epoch(a_replay_epoch_w),
      .rx_peer_valid(a_peer_valid_w),
      .rx_peer_ack(a_peer_ack_w),
      .rx_peer_replay_req(a_peer_replay_req_w),
      .rx_peer_replay_epoch(a_peer_replay_epoch_w),
      .rx_peer_credit_valid(a_peer_credit_valid_w),
      .rx_peer_credit(a_peer_credit_w),
      .rx_return_req(a_return_req_w),
      .rx_return_snp(a_return_snp_w),
      .rx_return_rsp(a_return_rsp_w),
      .rx_return_dat(a_return_dat_w),
      .tx_return_take(a_tx_return_take_w),
      .tx_return_req(a_tx_return_req_w),
      .tx_return_snp(a_tx_return_snp_w),
      .tx_return_rsp(a_tx_return_rsp_w),
      .tx_return_dat(a_tx_return_dat_w),
      .cfg_replay_timer(a_cfg_replay_timer),
      .cfg_replay_limit(a_cfg_replay_limit),
      .tx_replay_limit_hit(a_tx_replay_limit_hit_w),
      .stat_replay(a_stat_replay),
      .stat_replay_timeout(a_stat_replay_timeout),
      .stat_credit_error(a_stat_credit_error),
      .phy_tx_valid(a_phy_tx_valid),
      .phy_tx_flit(a_phy_tx_flit)
  );

  // Side A receiver
  mcb_link_rx #(
      .SEQ_W(SEQ_W)
  ) a_rx (
      .clk(clk),
      .rst_n(a_rst_n),
      .phy_rx_valid(a_phy_rx_valid),
      .phy_rx_flit(a_phy_rx_flit),
      .req_valid(a_rx_req_valid),
      .req_ready(a_rx_req_ready),
      .req_hdr(a_rx_req_hdr),
      .req_data(a_rx_req_data),
      .snp_valid(a_rx_snp_valid),
      .snp_ready(a_rx_snp_ready),
      .snp_hdr(a_rx_snp_hdr),
      .rsp_valid(a_rx_rsp_valid),
      .rsp_ready(a_rx_rsp_ready),
      .rsp_hdr(a_rx_rsp_hdr),
      .dat_valid(a_rx_dat_valid),
      .dat_ready(a_rx_dat_ready),
      .dat_hdr(a_rx_dat_hdr),
      .dat_data(a_rx_dat_data),
      .req_credit_free(a_req_credit_free),
      .snp_credit_free(a_snp_credit_free),
      .cfg_req_credits(a_cfg_req_credits),
      .cfg_link_enable(a_cfg_link_enable),
      .tx_replay_limit_hit(a_tx_replay_limit_hit_w),
      .tx_return_take(a_tx_return_take_w),
      .tx_return_req(a_tx_return_req_w),
      .tx_return_snp(a_tx_return_snp_w),
      .tx_return_rsp(a_tx_return_rsp_w),
      .tx_return_dat(a_tx_return_dat_w),
      .link_enabled(a_link_enabled_w),
      .link_up(a_link_up_w),
      .link_down(a_link_down_w),
      .init_seen(a_init_seen_w),
      .ack_seq(a_ack_seq_w),
      .replay_req(a_replay_req_w),
      .replay_epoch(a_replay_epoch_w),
      .peer_valid(a_peer_valid_w),
      .peer_ack(a_peer_ack_w),
      .peer_replay_req(a_peer_replay_req_w),
      .peer_replay_epoch(a_peer_replay_epoch_w),
      .peer_credit_valid(a_peer_credit_valid_w),
      .peer_credit(a_peer_credit_w),
      .return_req(a_return_req_w),
      .return_snp(a_return_snp_w),
      .return_rsp(a_return_rsp_w),
      .return_dat(a_return_dat_w),
      .stat_crc_error(a_stat_crc_error),
      .stat_seq_error(a_stat_seq_error),
      .stat_peer_reset(a_stat_peer_reset),
      .stat_proto_error(a_stat_proto_error)
  );

  // Side A status
  assign a_link_enabled = a_link_enabled_w;
  assign a_link_up = a_link_up_w;
  assign a_link_down = a_link_down_w;
  assign a_init_seen = a_init_seen_w;
  assign a_replay_req = a_replay_req_w;
  assign a_ack_seq = a_ack_seq_w;
  assign a_replay_limit_hit = a_tx_replay_limit_hit_w;

  // Side A status word for the monitor
  assign a_status = {
    a_stat_proto_error,
    a_stat_credit_error,
    a_stat_replay_timeout,
    a_stat_replay,
    a_stat_peer_reset,
    a_stat_seq_error,
    a_stat_crc_error,
    a_tx_replay_limit_hit_w,
    a_replay_req_w,
    a_link_down_w,
    a_link_up_w
  };

  // Side B transmitter
  mcb_link_tx #(
      .SEQ_W(SEQ_W)
  ) b_tx (
      .clk(clk),
      .rst_n(b_rst_n),
      .req_valid(b_tx_req_valid),
      .req_ready(b_tx_req_ready),
      .req_hdr(b_tx_req_hdr),
      .req_data(b_tx_req_data),
      .snp_valid(b_tx_snp_valid),
      .snp_ready(b_tx_snp_ready),
      .snp_hdr(b_tx_snp_hdr),
      .rsp_valid(b_tx_rsp_valid),
      .rsp_ready(b_tx_rsp_ready),
      .rsp_hdr(b_tx_rsp_hdr),
      .dat_valid(b_tx_dat_valid),
      .dat_ready(b_tx_dat_ready),
      .dat_hdr(b_tx_dat_hdr),
      .dat_data(b_tx_dat_data),
      .rx_link_enabled(b_link_enabled_w),
      .rx_link_up(b_link_up_w),
      .rx_link_down(b_link_down_w),
      .rx_init_seen(b_init_seen_w),
      .rx_ack_seq(b_ack_seq_w),
      .rx_replay_req(b_replay_req_w),
      .rx_replay_epoch(b_replay_epoch_w),
      .rx_peer_valid(b_peer_valid_w),
      .rx_peer_ack(b_peer_ack_w),
      .rx_peer_replay_req(b_peer_replay_req_w),
      .rx_peer_replay_epoch(b_peer_replay_epoch_w),
      .rx_peer_credit_valid(b_peer_credit_valid_w),
      .rx_peer_credit(b_peer_credit_w),
      .rx_return_req(b_return_req_w),
      .rx_return_snp(b_return_snp_w),
      .rx_return_rsp(b_return_rsp_w),
      .rx_return_dat(b_return_dat_w),
      .tx_return_take(b_tx_return_take_w),
      .tx_return_req(b_tx_return_req_w),
      .tx_return_snp(b_tx_return_snp_w),
      .tx_return_rsp(b_tx_return_rsp_w),
      .tx_return_dat(b_tx_return_dat_w),
      .cfg_replay_timer(b_cfg_replay_timer),
      .cfg_replay_limit(b_cfg_replay_limit),
      .tx_replay_limit_hit(b_tx_replay_limit_hit_w),
      .stat_replay(b_stat_replay),
      .stat_replay_timeout(b_stat_replay_timeout),
      .stat_credit_error(b_stat_credit_error),
      .phy_tx_valid(b_phy_tx_valid),
      .phy_tx_flit(b_phy_tx_flit)
  );

  // Side B receiver
  mcb_link_rx #(
      .SEQ_W(SEQ_W)
  ) b_rx (
      .clk(clk),
      .rst_n(b_rst_n),
      .phy_rx_valid(b_phy_rx_valid),
      .phy_rx_flit(b_phy_rx_flit),
      .req_valid(b_rx_req_valid),
      .req_ready(b_rx_req_ready),
      .req_hdr(b_rx_req_hdr),
      .req_data(b_rx_req_data),
      .snp_valid(b_rx_snp_valid),
      .snp_ready(b_rx_snp_ready),
      .snp_hdr(b_rx_snp_hdr),
      .rsp_valid(b_rx_rsp_valid),
      .rsp_ready(b_rx_rsp_ready),
      .rsp_hdr(b_rx_rsp_hdr),
      .dat_valid(b_rx_dat_valid),
      .dat_ready(b_rx_dat_ready),
      .dat_hdr(b_rx_dat_hdr),
      .dat_data(b_rx_dat_data),
      .req_credit_free(b_req_credit_free),
      .snp_credit_free(b_snp_credit_free),
      .cfg_req_credits(b_cfg_req_credits),
      .cfg_link_enable(b_cfg_link_enable),
      .tx_replay_limit_hit(b_tx_replay_limit_hit_w),
      .tx_return_take(b_tx_return_take_w),
      .tx_return_req(b_tx_return_req_w),
      .tx_return_snp(b_tx_return_snp_w),
      .tx_return_rsp(b_tx_return_rsp_w),
      .tx_return_dat(b_tx_return_dat_w),
      .link_enabled(b_link_enabled_w),
      .link_up(b_link_up_w),
      .link_down(b_link_down_w),
      .init_seen(b_init_seen_w),
      .ack_seq(b_ack_seq_w),
      .replay_req(b_replay_req_w),
      .replay_epoch(b_replay_epoch_w),
      .peer_valid(b_peer_valid_w),
      .peer_ack(b_peer_ack_w),
      .peer_replay_req(b_peer_replay_req_w),
      .peer_replay_epoch(b_peer_replay_epoch_w),
      .peer_credit_valid(b_peer_credit_valid_w),
      .peer_credit(b_peer_credit_w),
      .return_req(b_return_req_w),
      .return_snp(b_return_snp_w),
      .return_rsp(b_return_rsp_w),
      .return_dat(b_return_dat_w),
      .stat_crc_error(b_stat_crc_error),
      .stat_seq_error(b_stat_seq_error),
      .stat_peer_reset(b_stat_peer_reset),
      .stat_proto_error(b_stat_proto_error)
  );

  // Side B status
  assign b_link_enabled = b_link_enabled_w;
  assign b_link_up = b_link_up_w;
  assign b_link_down = b_link_down_w;
  assign b_init_seen = b_init_seen_w;
  assign b_replay_req = b_replay_req_w;
  assign b_ack_seq = b_ack_seq_w;
  assign b_replay_limit_hit = b_tx_replay_limit_hit_w;

  // Side B status word for the monitor
  assign b_status = {
    b_stat_proto_error,
    b_stat_credit_error,
    b_stat_replay_timeout,
    b_stat_replay,
    b_stat_peer_reset,
    b_stat_seq_error,
    b_stat_crc_error,
    b_tx_replay_limit_hit_w,
    b_replay_req_w,
    b_link_down_w,
    b_link_up_w
  };

endmodule
