// Link transmitter and receiver pair

module mcb_link #(
    parameter integer SEQ_W           = 8,
    parameter integer SOCKET_W        = 2,
    parameter integer REQ_CREDITS_MAX = 128,
    parameter integer SNP_CREDITS     = 64,
    parameter integer RSP_CREDITS     = 128,
    parameter integer DAT_CREDITS     = 128,
    parameter integer RSP_DEPTH       = 128,
    parameter integer DAT_DEPTH       = 128
) (
    input wire clk,
    input wire rst_n,

    // Transmit classes
    input  wire         tx_req_valid,
    output wire         tx_req_ready,
    input  wire [127:0] tx_req_hdr,
    input  wire [511:0] tx_req_data,
    input  wire         tx_snp_valid,
    output wire         tx_snp_ready,
    input  wire [127:0] tx_snp_hdr,
    input  wire         tx_rsp_valid,
    output wire         tx_rsp_ready,
    input  wire [127:0] tx_rsp_hdr,
    input  wire         tx_dat_valid,
    output wire         tx_dat_ready,
    input  wire [127:0] tx_dat_hdr,
    input  wire [511:0] tx_dat_data,

    // Receive classes
    output wire         rx_req_valid,
    input  wire         rx_req_ready,
    output wire [127:0] rx_req_hdr,
    output wire [511:0] rx_req_data,
    output wire         rx_snp_valid,
    input  wire         rx_snp_ready,
    output wire [127:0] rx_snp_hdr,
    output wire         rx_rsp_valid,
    input  wire         rx_rsp_ready,
    output wire [127:0] rx_rsp_hdr,
    output wire         rx_dat_valid,
    input  wire         rx_dat_ready,
    output wire [127:0] rx_dat_hdr,
    output wire [511:0] rx_dat_data,

    // Credit frees of the REQ and SNP consumers
    input wire req_credit_free,
    input wire snp_credit_free,

    // Configuration
    input wire        cfg_link_enable,
    input wire [ 7:0] cfg_req_credits,
    input wire [15:0] cfg_replay_timer,
    input wire [ 7:0] cfg_replay_limit,

    // PHY
    output wire         phy_tx_valid,
    output wire [575:0] phy_tx_flit,
    input  wire         phy_rx_valid,
    input  wire [575:0] phy_rx_flit,

    // State and events
    output wire             link_enabled,
    output wire             link_up,
    output wire             link_down,
    output wire             init_seen,
    output wire [SEQ_W-1:0] ack_seq,
    output wire             replay_req,
    output wire             replay_limit_hit,
    output wire             stat_crc_error,
    output wire             stat_seq_error,
    output wire             stat_peer_reset,
    output wire             stat_proto_error,
    output wire             stat_replay,
    output wire             stat_replay_timeout,
    output wire             stat_credit_error
);

  // Receiver state for the transmitter
  wire             replay_epoch;
  wire             peer_valid;
  wire [SEQ_W-1:0] peer_ack;
  wire             peer_replay_req;
  wire             peer_replay_epoch;
  wire             peer_credit_valid;
  wire [     11:0] peer_credit;
  wire [      7:0] return_req;
  wire [      7:0] return_snp;
  wire [      7:0] return_rsp;
  wire [      7:0] return_dat;

  // Replay loop measured by the transmitter
  localparam integer LoopW = 16;

  wire             loop_valid;
  wire [LoopW-1:0] loop_cycles;

  // Credit returns the transmitter takes
  wire             return_take;
  wire [      2:0] return_take_req;
  wire [      2:0] return_take_snp;
  wire [      2:0] return_take_rsp;
  wire [      2:0] return_take_dat;

  mcb_link_tx #(
      .SEQ_W          (SEQ_W),
      .SOCKET_W       (SOCKET_W),
      .REQ_CREDITS_MAX(REQ_CREDITS_MAX),
      .SNP_CREDITS    (SNP_CREDITS),
      .RSP_CREDITS    (RSP_CREDITS),
      .DAT_CREDITS    (DAT_CREDITS),
      .LOOP_W         (LoopW)
  ) u_tx (
      .clk                 (clk),
      .rst_n               (rst_n),
      .req_valid           (tx_req_valid),
      .req_ready           (tx_req_ready),
      .req_hdr             (tx_req_hdr),
      .req_data            (tx_req_data),
      .snp_valid           (tx_snp_valid),
      .snp_ready           (tx_snp_ready),
      .snp_hdr             (tx_snp_hdr),
      .rsp_valid           (tx_rsp_valid),
      .rsp_ready           (tx_rsp_ready),
      .rsp_hdr             (tx_rsp_hdr),
      .dat_valid           (tx_dat_valid),
      .dat_ready           (tx_dat_ready),
      .dat_hdr             (tx_dat_hdr),
      .dat_data            (tx_dat_data),
      .rx_link_enabled     (link_enabled),
      .rx_link_up          (link_up),
      .rx_link_down        (link_down),
      .rx_init_seen        (init_seen),
      .rx_ack_seq          (ack_seq),
      .rx_replay_req       (replay_req),
      .rx_replay_epoch     (replay_epoch),
      .rx_peer_valid       (peer_valid),
      .rx_peer_ack         (peer_ack),
      .rx_peer_replay_req  (peer_replay_req),
      .rx_peer_replay_epoch(peer_replay_epoch),
      .rx_peer_credit_valid(peer_credit_valid),
      .rx_peer_credit      (peer_credit),
      .rx_return_req       (return_req),
      .rx_return_snp       (return_snp),
      .rx_return_rsp       (return_rsp),
      .rx_return_dat       (return_dat),
      .tx_return_take      (return_take),
      .tx_return_req       (return_take_req),
      .tx_return_snp       (return_take_snp),
      .tx_return_rsp       (return_take_rsp),
      .tx_return_dat       (return_take_dat),
      .cfg_replay_timer    (cfg_replay_timer),
      .cfg_replay_limit    (cfg_replay_limit),
      .tx_replay_limit_hit (replay_limit_hit),
      .stat_replay         (stat_replay),
      .stat_replay_timeout (stat_replay_timeout),
      .stat_credit_error   (stat_credit_error),
      .tx_loop_valid       (loop_valid),
      .tx_loop_cycles      (loop_cycles),
      .phy_tx_valid        (phy_tx_valid),
      .phy_tx_flit         (phy_tx_flit)
  );

  mcb_link_rx #(
      .SEQ_W      (SEQ_W),
      .SOCKET_W   (SOCKET_W),
      .SNP_CREDITS(SNP_CREDITS),
      .RSP_CREDITS(RSP_CREDITS),
      .DAT_CREDITS(DAT_CREDITS),
      .REQ_DEPTH  (REQ_CREDITS_MAX),
      .SNP_DEPTH  (SNP_CREDITS),
      .RSP_DEPTH  (RSP_DEPTH),
      .DAT_DEPTH  (DAT_DEPTH),
      .LOOP_W     (LoopW)
  ) u_rx (
      .clk                (clk),
      .rst_n              (rst_n),
      .phy_rx_valid       (phy_rx_valid),
      .phy_rx_flit        (phy_rx_flit),
      .req_valid          (rx_req_valid),
      .req_ready          (rx_req_ready),
      .req_hdr            (rx_req_hdr),
      .req_data           (rx_req_data),
      .snp_valid          (rx_snp_valid),
      .snp_ready          (rx_snp_ready),
      .snp_hdr            (rx_snp_hdr),
      .rsp_valid          (rx_rsp_valid),
      .rsp_ready          (rx_rsp_ready),
      .rsp_hdr            (rx_rsp_hdr),
      .dat_valid          (rx_dat_valid),
      .dat_ready          (rx_dat_ready),
      .dat_hdr            (rx_dat_hdr),
      .dat_data           (rx_dat_data),
      .req_credit_free    (req_credit_free),
      .snp_credit_free    (snp_credit_free),
      .cfg_req_credits    (cfg_req_credits),
      .cfg_link_enable    (cfg_link_enable),
      .tx_replay_limit_hit(replay_limit_hit),
      .tx_loop_valid      (loop_valid),
      .tx_loop_cycles     (loop_cycles),
      .tx_return_take     (return_take),
      .tx_return_req      (return_take_req),
      .tx_return_snp      (return_take_snp),
      .tx_return_rsp      (return_take_rsp),
      .tx_return_dat      (return_take_dat),
      .link_enabled       (link_enabled),
      .link_up            (link_up),
      .link_down          (link_down),
      .init_seen          (init_seen),
      .ack_seq            (ack_seq),
      .replay_req         (replay_req),
      .replay_epoch       (replay_epoch),
      .peer_valid         (peer_valid),
      .peer_ack           (peer_ack),
      .peer_replay_req    (peer_replay_req),
      .peer_replay_epoch  (peer_replay_epoch),
      .peer_credit_valid  (peer_credit_valid),
      .peer_credit        (peer_credit),
      .return_req         (return_req),
      .return_snp         (return_snp),
      .return_rsp         (return_rsp),
      .return_dat         (return_dat),
      .stat_crc_error     (stat_crc_error),
      .stat_seq_error     (stat_seq_error),
      .stat_peer_reset    (stat_peer_reset),
      .stat_proto_error   (stat_proto_error)
  );

endmodule
