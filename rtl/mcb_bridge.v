// Maunder-CCB bridge

module mcb_bridge #(
    parameter integer NUM_LINKS       = 1,
    parameter integer FILTER_SETS     = 4096,
    parameter integer FILTER_WAYS     = 16,
    parameter integer TRACKER_ENTRIES = 128,
    parameter integer RSNP_ENTRIES    = 64,
    parameter integer PROXY_ENTRIES   = 128,
    parameter integer GRANT_ENTRIES   = 128,
    parameter integer SNOOP_ENTRIES   = 64,
    parameter integer SNOOP_RESERVED  = 8,
    parameter integer SEQ_W           = 8,
    parameter integer REQ_CREDITS_MAX = 128,
    parameter integer SNP_CREDITS     = 64,
    parameter integer RSP_CREDITS     = 128,
    parameter integer DAT_CREDITS     = 128,
    parameter integer RSP_DEPTH       = 128,
    parameter integer DAT_DEPTH       = 128
) (
    input wire clk,
    input wire rst_n,

    // Die REQ in
    input  wire        die_req_in_valid,
    output wire        die_req_in_ready,
    input  wire [ 2:0] die_req_in_opcode,
    input  wire [47:0] die_req_in_addr,
    input  wire [ 9:0] die_req_in_txnid,

    // Die SNP in
    input  wire        die_snp_in_valid,
    output wire        die_snp_in_ready,
    input  wire [ 1:0] die_snp_in_opcode,
    input  wire [47:0] die_snp_in_addr,
    input  wire [ 9:0] die_snp_in_txnid,

    // Die RSP in
    input  wire       die_rsp_in_valid,
    output wire       die_rsp_in_ready,
    input  wire [1:0] die_rsp_in_opcode,
    input  wire [9:0] die_rsp_in_txnid,
    input  wire [9:0] die_rsp_in_dbid,
    input  wire [1:0] die_rsp_in_state,
    input  wire       die_rsp_in_err,

    // Die DAT in
    input  wire         die_dat_in_valid,
    output wire         die_dat_in_ready,
    input  wire [  1:0] die_dat_in_opcode,
    input  wire [  9:0] die_dat_in_txnid,
    input  wire [  9:0] die_dat_in_dbid,
    input  wire [  1:0] die_dat_in_state,
    input  wire         die_dat_in_dirty,
    input  wire         die_dat_in_err,
    input  wire [511:0] die_dat_in_data,

    // Die REQ out
    output wire        die_req_out_valid,
    input  wire        die_req_out_ready,
    output wire [ 2:0] die_req_out_opcode,
    output wire [47:0] die_req_out_addr,
    output wire [ 9:0] die_req_out_txnid,

    // Die SNP out
    output wire        die_snp_out_valid,
    input  wire        die_snp_out_ready,
    output wire [ 1:0] die_snp_out_opcode,
    output wire [47:0] die_snp_out_addr,
    output wire [ 9:0] die_snp_out_txnid,

    // Die RSP out
    output wire       die_rsp_out_valid,
    input  wire       die_rsp_out_ready,
    output wire [1:0] die_rsp_out_opcode,
    output wire [9:0] die_rsp_out_txnid,
    output wire [9:0] die_rsp_out_dbid,
    output wire [1:0] die_rsp_out_state,
    output wire       die_rsp_out_err,

    // Die DAT out
    output wire         die_dat_out_valid,
    input  wire         die_dat_out_ready,
    output wire [  1:0] die_dat_out_opcode,
    output wire [  9:0] die_dat_out_txnid,
    output wire [  9:0] die_dat_out_dbid,
    output wire [  1:0] die_dat_out_state,
    output wire         die_dat_out_dirty,
    output wire         die_dat_out_err,
    output wire [511:0] die_dat_out_data,

    // PHY
    output wire [    NUM_LINKS-1:0] phy_tx_valid,
    output wire [NUM_LINKS*576-1:0] phy_tx_flit,
    input  wire [    NUM_LINKS-1:0] phy_rx_valid,
    input  wire [NUM_LINKS*576-1:0] phy_rx_flit,

    // APB
    input  wire        apb_psel,
    input  wire        apb_penable,
    input  wire        apb_pwrite,
    input  wire [11:0] apb_paddr,
    input  wire [31:0] apb_pwdata,
    output wire [31:0] apb_prdata,
    output wire        apb_pready,
    output wire        apb_pslverr,
    output wire        irq
);

  // Shared include files define more names than the top uses
  /* verilator lint_off UNUSEDPARAM */
  `include "mcb_defs.vh"
  `include "mcb_flit.vh"
  `include "mcb_csr_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer HDR_W = MCB_SLOT_W;
  localparam integer LINE_W = MCB_LINE_W;
  localparam integer FLIT_W = MCB_FLIT_W;
  localparam integer ADDR_W = MCB_ADDR_W;
  localparam integer TXNID_W = MCB_TXNID_W;
  localparam integer KIND_W = MCB_ERR_KIND_W;
  localparam integer PRESENCE_W = NUM_LINKS;
  localparam integer LINK_ERRS = 7;
  localparam integer TRK_ERRS = 7;
  localparam integer PRX_ERRS = 6;
  localparam integer SE_ERRS = 3;
  localparam integer UNIT_ERRS = 1 + TRK_ERRS + PRX_ERRS + SE_ERRS;
  localparam integer ERR_SOURCES = UNIT_ERRS + LINK_ERRS * NUM_LINKS;

  // Synchronize the reset release
  wire rst_sync_n;
  wire rst_release;

  mcb_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_n_in   (rst_n),
      .rst_n_out  (rst_sync_n),
      .release_out(rst_release)
  );

  // Configuration
  wire [                 1:0] cfg_socket_id;
  wire [                15:0] cfg_range_valid;
  wire [           16*42-1:0] cfg_range_base;
  wire [           16*42-1:0] cfg_range_limit;
  wire [            16*2-1:0] cfg_range_home;
  wire [                15:0] cfg_replay_timer;
  wire [                 7:0] cfg_replay_limit;
  wire [     NUM_LINKS*8-1:0] cfg_req_credits;
  wire [       NUM_LINKS-1:0] cfg_link_enable;

  // Link state and events
  wire [       NUM_LINKS-1:0] link_up;
  wire [       NUM_LINKS-1:0] link_down;
  wire [       NUM_LINKS-1:0] link_init_seen;
  wire [       NUM_LINKS-1:0] link_replay_req;
  wire [       NUM_LINKS-1:0] link_crc_error;
  wire [       NUM_LINKS-1:0] link_seq_error;
  wire [       NUM_LINKS-1:0] link_peer_reset;
  wire [       NUM_LINKS-1:0] link_proto_error;
  wire [       NUM_LINKS-1:0] link_replay;
  wire [       NUM_LINKS-1:0] link_replay_timeout;
  wire [       NUM_LINKS-1:0] link_credit_error;
  wire [       NUM_LINKS-1:0] link_replay_limit_hit;

  // Link class streams, receive side
  wire [       NUM_LINKS-1:0] lrx_req_valid;
  wire [       NUM_LINKS-1:0] lrx_req_ready;
  wire [ NUM_LINKS*HDR_W-1:0] lrx_req_hdr;
  wire [NUM_LINKS*LINE_W-1:0] lrx_req_data;
  wire [       NUM_LINKS-1:0] lrx_snp_valid;
  wire [       NUM_LINKS-1:0] lrx_snp_ready;
  wire [ NUM_LINKS*HDR_W-1:0] lrx_snp_hdr;
  wire [       NUM_LINKS-1:0] lrx_rsp_valid;
  wire [       NUM_LINKS-1:0] lrx_rsp_ready;
  wire [ NUM_LINKS*HDR_W-1:0] lrx_rsp_hdr;
  wire [       NUM_LINKS-1:0] lrx_dat_valid;
  wire [       NUM_LINKS-1:0] lrx_dat_ready;
  wire [ NUM_LINKS*HDR_W-1:0] lrx_dat_hdr;
  wire [NUM_LINKS*LINE_W-1:0] lrx_dat_data;

  // Link class streams, transmit side
  wire [       NUM_LINKS-1:0] ltx_req_valid;
  wire [       NUM_LINKS-1:0] ltx_req_ready;
  wire [ NUM_LINKS*HDR_W-1:0] ltx_req_hdr;
  wire [NUM_LINKS*LINE_W-1:0] ltx_req_data;
  wire [       NUM_LINKS-1:0] ltx_snp_valid;
  wire [       NUM_LINKS-1:0] ltx_snp_ready;
  wire [ NUM_LINKS*HDR_W-1:0] ltx_snp_hdr;
  wire [       NUM_LINKS-1:0] ltx_rsp_valid;
  wire [       NUM_LINKS-1:0] ltx_rsp_ready;
  wire [ NUM_LINKS*HDR_W-1:0] ltx_rsp_hdr;
  wire [       NUM_LINKS-1:0] ltx_dat_valid;
  wire [       NUM_LINKS-1:0] ltx_dat_ready;
  wire [ NUM_LINKS*HDR_W-1:0] ltx_dat_hdr;
  wire [NUM_LINKS*LINE_W-1:0] ltx_dat_data;

  // Credit frees from the proxy and the remote-snoop table
  wire [       NUM_LINKS-1:0] req_credit_free;
  wire [       NUM_LINKS-1:0] snp_credit_free;

  // Pair a transmitter and a receiver on each link
  genvar k;
  generate
    for (k = 0; k < NUM_LINKS; k = k + 1) begin : g_link
      /* verilator lint_off PINCONNECTEMPTY */
      // The enable state is seen through link_up and link_down
      mcb_link #(
          .SEQ_W          (SEQ_W),
          .SOCKET_W       (MCB_SOCKET_W),
          .REQ_CREDITS_MAX(REQ_CREDITS_MAX),
          .SNP_CREDITS    (SNP_CREDITS),
          .RSP_CREDITS    (RSP_CREDITS),
          .DAT_CREDITS    (DAT_CREDITS),
          .RSP_DEPTH      (RSP_DEPTH),
          .DAT_DEPTH      (DAT_DEPTH)
      ) u_link (
          .clk                (clk),
          .rst_n              (rst_sync_n),
          .tx_req_valid       (ltx_req_valid[k]),
          .tx_req_ready       (ltx_req_ready[k]),
          .tx_req_hdr         (ltx_req_hdr[k*HDR_W+:HDR_W]),
          .tx_req_data        (ltx_req_data[k*LINE_W+:LINE_W]),
          .tx_snp_valid       (ltx_snp_valid[k]),
          .tx_snp_ready       (ltx_snp_ready[k]),
          .tx_snp_hdr         (ltx_snp_hdr[k*HDR_W+:HDR_W]),
          .tx_rsp_valid       (ltx_rsp_valid[k]),
          .tx_rsp_ready       (ltx_rsp_ready[k]),
          .tx_rsp_hdr         (ltx_rsp_hdr[k*HDR_W+:HDR_W]),
          .tx_dat_valid       (ltx_dat_valid[k]),
          .tx_dat_ready       (ltx_dat_ready[k]),
          .tx_dat_hdr         (ltx_dat_hdr[k*HDR_W+:HDR_W]),
          .tx_dat_data        (ltx_dat_data[k*LINE_W+:LINE_W]),
          .rx_req_valid       (lrx_req_valid[k]),
          .rx_req_ready       (lrx_req_ready[k]),
          .rx_req_hdr         (lrx_req_hdr[k*HDR_W+:HDR_W]),
          .rx_req_data        (lrx_req_data[k*LINE_W+:LINE_W]),
          .rx_snp_valid       (lrx_snp_valid[k]),
          .rx_snp_ready       (lrx_snp_ready[k]),
          .rx_snp_hdr         (lrx_snp_hdr[k*HDR_W+:HDR_W]),
          .rx_rsp_valid       (lrx_rsp_valid[k]),
          .rx_rsp_ready       (lrx_rsp_ready[k]),
          .rx_rsp_hdr         (lrx_rsp_hdr[k*HDR_W+:HDR_W]),
          .rx_dat_valid       (lrx_dat_valid[k]),
          .rx_dat_ready       (lrx_dat_ready[k]),
          .rx_dat_hdr         (lrx_dat_hdr[k*HDR_W+:HDR_W]),
          .rx_dat_data        (lrx_dat_data[k*LINE_W+:LINE_W]),
          .req_credit_free    (req_credit_free[k]),
          .snp_credit_free    (snp_credit_free[k]),
          .cfg_link_enable    (cfg_link_enable[k]),
          .cfg_req_credits    (cfg_req_credits[k*8+:8]),
          .cfg_replay_timer   (cfg_replay_timer),
          .cfg_replay_limit   (cfg_replay_limit),
          .phy_tx_valid       (phy_tx_valid[k]),
          .phy_tx_flit        (phy_tx_flit[k*FLIT_W+:FLIT_W]),
          .phy_rx_valid       (phy_rx_valid[k]),
          .phy_rx_flit        (phy_rx_flit[k*FLIT_W+:FLIT_W]),
          .link_enabled       (),
          .link_up            (link_up[k]),
          .link_down          (link_down[k]),
          .init_seen          (link_init_seen[k]),
          .ack_seq            (),
          .replay_req         (link_replay_req[k]),
          .replay_limit_hit   (link_replay_limit_hit[k]),
          .stat_crc_error     (link_crc_error[k]),
          .stat_seq_error     (link_seq_error[k]),
          .stat_peer_reset    (link_peer_reset[k]),
          .stat_proto_error   (link_proto_error[k]),
          .stat_replay        (link_replay[k]),
          .stat_replay_timeout(link_replay_timeout[k]),
          .stat_credit_error  (link_credit_error[k])
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  endgenerate

  // Fabric port to the outbound tracker
  wire                 trk_req_valid;
  wire                 trk_req_ready;
  wire [          2:0] trk_req_opcode;
  wire [         47:0] trk_req_addr;
  wire [          9:0] trk_req_txnid;
  wire [          1:0] trk_req_link;
  wire [         47:0] trk_req_next_addr;
  wire                 trk_req_next_wb;
  wire                 trk_req_given;
  wire                 trk_give_valid;
  wire [         47:0] trk_give_addr;
  wire [NUM_LINKS-1:0] trk_req_link_full;

  wire                 trk_rsp_in_valid;
  wire                 trk_rsp_in_ready;
  wire [          1:0] trk_rsp_in_opcode;
  wire [          9:0] trk_rsp_in_txnid;
  wire [          9:0] trk_rsp_in_dbid;
  wire [          1:0] trk_rsp_in_state;
  wire                 trk_rsp_in_err;

  wire                 trk_dat_in_valid;
  wire                 trk_dat_in_ready;
  wire [          1:0] trk_dat_in_opcode;
  wire [          9:0] trk_dat_in_txnid;
  wire [          9:0] trk_dat_in_dbid;
  wire [          1:0] trk_dat_in_state;
  wire                 trk_dat_in_dirty;
  wire                 trk_dat_in_err;
  wire [        511:0] trk_dat_in_data;

  wire                 trk_snp_out_valid;
  wire                 trk_snp_out_ready;
  wire [          1:0] trk_snp_out_opcode;
  wire [         47:0] trk_snp_out_addr;
  wire [          9:0] trk_snp_out_txnid;

  wire                 trk_rsp_out_valid;
  wire                 trk_rsp_out_ready;
  wire [          1:0] trk_rsp_out_opcode;
  wire [          9:0] trk_rsp_out_txnid;
  wire [          9:0] trk_rsp_out_dbid;
  wire [          1:0] trk_rsp_out_state;
  wire                 trk_rsp_out_err;

  wire                 trk_dat_out_valid;
  wire                 trk_dat_out_ready;
  wire [          1:0] trk_dat_out_opcode;
  wire [          9:0] trk_dat_out_txnid;
  wire [          9:0] trk_dat_out_dbid;
  wire [          1:0] trk_dat_out_state;
  wire                 trk_dat_out_dirty;
  wire                 trk_dat_out_err;
  wire [        511:0] trk_dat_out_data;

  // Fabric port to the inbound proxy
  wire                 prx_rsp_in_valid;
  wire                 prx_rsp_in_ready;
  wire [          1:0] prx_rsp_in_opcode;
  wire [          9:0] prx_rsp_in_txnid;
  wire [          9:0] prx_rsp_in_dbid;
  wire [          1:0] prx_rsp_in_state;
  wire                 prx_rsp_in_err;

  wire                 prx_dat_in_valid;
  wire                 prx_dat_in_ready;
  wire [          1:0] prx_dat_in_opcode;
  wire [          9:0] prx_dat_in_txnid;
  wire [          9:0] prx_dat_in_dbid;
  wire [          1:0] prx_dat_in_state;
  wire                 prx_dat_in_dirty;
  wire                 prx_dat_in_err;
  wire [        511:0] prx_dat_in_data;

  wire                 prx_req_out_valid;
  wire                 prx_req_out_ready;
  wire [          2:0] prx_req_out_opcode;
  wire [         47:0] prx_req_out_addr;
  wire [          9:0] prx_req_out_txnid;

  wire                 prx_rsp_out_valid;
  wire                 prx_rsp_out_ready;
  wire [          1:0] prx_rsp_out_opcode;
  wire [          9:0] prx_rsp_out_txnid;
  wire [          9:0] prx_rsp_out_dbid;
  wire [          1:0] prx_rsp_out_state;
  wire                 prx_rsp_out_err;
  wire [          6:0] prx_rsp_out_entry;

  wire                 prx_dat_out_valid;
  wire                 prx_dat_out_ready;
  wire [          1:0] prx_dat_out_opcode;
  wire [          9:0] prx_dat_out_txnid;
  wire [          9:0] prx_dat_out_dbid;
  wire [          1:0] prx_dat_out_state;
  wire                 prx_dat_out_dirty;
  wire                 prx_dat_out_err;
  wire [        511:0] prx_dat_out_data;

  // Proxy messages transferred to the die
  wire                 fab_ack_sent_valid;
  wire [          6:0] fab_ack_sent_entry;
  wire                 fab_wd_sent_valid;
  wire [          6:0] fab_wd_sent_entry;

  // Fabric port to the snoop engine
  wire                 se_snp_in_valid;
  wire                 se_snp_in_ready;
  wire                 se_snp_hold;
  wire [          1:0] se_snp_in_opcode;
  wire [         47:0] se_snp_in_addr;
  wire [          9:0] se_snp_in_txnid;

  wire                 se_miss_valid;
  wire [          9:0] se_miss_txnid;
  wire                 fab_miss_room;
  wire                 fab_rsp_pause;
  wire                 se_rsp_out_valid;
  wire                 se_rsp_out_ready;
  wire [          1:0] se_rsp_out_opcode;
  wire [          9:0] se_rsp_out_txnid;
  wire [          9:0] se_rsp_out_dbid;
  wire [          1:0] se_rsp_out_state;
  wire                 se_rsp_out_err;

  wire                 se_dat_out_valid;
  wire                 se_dat_out_ready;
  wire [          1:0] se_dat_out_opcode;
  wire [          9:0] se_dat_out_txnid;
  wire [          9:0] se_dat_out_dbid;
  wire [          1:0] se_dat_out_state;
  wire                 se_dat_out_dirty;
  wire                 se_dat_out_err;
  wire [        511:0] se_dat_out_data;

  // Decode errors
  wire                 fab_err_valid;
  wire [          3:0] fab_err_kind;
  wire [         47:0] fab_err_addr;
  wire [          9:0] fab_err_id;

  mcb_fabric_port #(
      .NUM_LINKS(NUM_LINKS)
  ) u_fabric (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .die_req_in_valid  (die_req_in_valid),
      .die_req_in_ready  (die_req_in_ready),
      .die_req_in_opcode (die_req_in_opcode),
      .die_req_in_addr   (die_req_in_addr),
      .die_req_in_txnid  (die_req_in_txnid),
      .die_snp_in_valid  (die_snp_in_valid),
      .die_snp_in_ready  (die_snp_in_ready),
      .die_snp_in_opcode (die_snp_in_opcode),
      .die_snp_in_addr   (die_snp_in_addr),
      .die_snp_in_txnid  (die_snp_in_txnid),
      .die_rsp_in_valid  (die_rsp_in_valid),
      .die_rsp_in_ready  (die_rsp_in_ready),
      .die_rsp_in_opcode (die_rsp_in_opcode),
      .die_rsp_in_txnid  (die_rsp_in_txnid),
      .die_rsp_in_dbid   (die_rsp_in_dbid),
      .die_rsp_in_state  (die_rsp_in_state),
      .die_rsp_in_err    (die_rsp_in_err),
      .die_dat_in_valid  (die_dat_in_valid),
      .die_dat_in_ready  (die_dat_in_ready),
      .die_dat_in_opcode (die_dat_in_opcode),
      .die_dat_in_txnid  (die_dat_in_txnid),
      .die_dat_in_dbid   (die_dat_in_dbid),
      .die_dat_in_state  (die_dat_in_state),
      .die_dat_in_dirty  (die_dat_in_dirty),
      .die_dat_in_err    (die_dat_in_err),
      .die_dat_in_data   (die_dat_in_data),
      .die_req_out_valid (die_req_out_valid),
      .die_req_out_ready (die_req_out_ready),
      .die_req_out_opcode(die_req_out_opcode),
      .die_req_out_addr  (die_req_out_addr),
      .die_req_out_txnid (die_req_out_txnid),
      .die_snp_out_valid (die_snp_out_valid),
      .die_snp_out_ready (die_snp_out_ready),
      .die_snp_out_opcode(die_snp_out_opcode),
      .die_snp_out_addr  (die_snp_out_addr),
      .die_snp_out_txnid (die_snp_out_txnid),
      .die_rsp_out_valid (die_rsp_out_valid),
      .die_rsp_out_ready (die_rsp_out_ready),
      .die_rsp_out_opcode(die_rsp_out_opcode),
      .die_rsp_out_txnid (die_rsp_out_txnid),
      .die_rsp_out_dbid  (die_rsp_out_dbid),
      .die_rsp_out_state (die_rsp_out_state),
      .die_rsp_out_err   (die_rsp_out_err),
      .die_dat_out_valid (die_dat_out_valid),
      .die_dat_out_ready (die_dat_out_ready),
      .die_dat_out_opcode(die_dat_out_opcode),
      .die_dat_out_txnid (die_dat_out_txnid),
      .die_dat_out_dbid  (die_dat_out_dbid),
      .die_dat_out_state (die_dat_out_state),
      .die_dat_out_dirty (die_dat_out_dirty),
      .die_dat_out_err   (die_dat_out_err),
      .die_dat_out_data  (die_dat_out_data),
      .cfg_socket_id     (cfg_socket_id),
      .cfg_range_valid   (cfg_range_valid),
      .cfg_range_base    (cfg_range_base),
      .cfg_range_limit   (cfg_range_limit),
      .cfg_range_home    (cfg_range_home),
      .trk_req_valid     (trk_req_valid),
      .trk_req_ready     (trk_req_ready),
      .trk_req_opcode    (trk_req_opcode),
      .trk_req_addr      (trk_req_addr),
      .trk_req_txnid     (trk_req_txnid),
      .trk_req_link      (trk_req_link),
      .trk_req_next_addr (trk_req_next_addr),
      .trk_req_next_wb   (trk_req_next_wb),
      .trk_req_given     (trk_req_given),
      .trk_give_valid    (trk_give_valid),
      .trk_give_addr     (trk_give_addr),
      .trk_req_link_full (trk_req_link_full),
      .trk_rsp_in_valid  (trk_rsp_in_valid),
      .trk_rsp_in_ready  (trk_rsp_in_ready),
      .trk_rsp_in_opcode (trk_rsp_in_opcode),
      .trk_rsp_in_txnid  (trk_rsp_in_txnid),
      .trk_rsp_in_dbid   (trk_rsp_in_dbid),
      .trk_rsp_in_state  (trk_rsp_in_state),
      .trk_rsp_in_err    (trk_rsp_in_err),
      .trk_dat_in_valid  (trk_dat_in_valid),
      .trk_dat_in_ready  (trk_dat_in_ready),
      .trk_dat_in_opcode (trk_dat_in_opcode),
      .trk_dat_in_txnid  (trk_dat_in_txnid),
      .trk_dat_in_dbid   (trk_dat_in_dbid),
      .trk_dat_in_state  (trk_dat_in_state),
      .trk_dat_in_dirty  (trk_dat_in_dirty),
      .trk_dat_in_err    (trk_dat_in_err),
      .trk_dat_in_data   (trk_dat_in_data),
      .prx_rsp_in_valid  (prx_rsp_in_valid),
      .prx_rsp_in_ready  (prx_rsp_in_ready),
      .prx_rsp_in_opcode (prx_rsp_in_opcode),
      .prx_rsp_in_txnid  (prx_rsp_in_txnid),
      .prx_rsp_in_dbid   (prx_rsp_in_dbid),
      .prx_rsp_in_state  (prx_rsp_in_state),
      .prx_rsp_in_err    (prx_rsp_in_err),
      .prx_dat_in_valid  (prx_dat_in_valid),
      .prx_dat_in_ready  (prx_dat_in_ready),
      .prx_dat_in_opcode (prx_dat_in_opcode),
      .prx_dat_in_txnid  (prx_dat_in_txnid),
      .prx_dat_in_dbid   (prx_dat_in_dbid),
      .prx_dat_in_state  (prx_dat_in_state),
      .prx_dat_in_dirty  (prx_dat_in_dirty),
      .prx_dat_in_err    (prx_dat_in_err),
      .prx_dat_in_data   (prx_dat_in_data),
      .se_snp_in_valid   (se_snp_in_valid),
      .se_snp_in_ready   (se_snp_in_ready),
      .se_snp_hold       (se_snp_hold),
      .se_snp_in_opcode  (se_snp_in_opcode),
      .se_snp_in_addr    (se_snp_in_addr),
      .se_snp_in_txnid   (se_snp_in_txnid),
      .prx_req_out_valid (prx_req_out_valid),
      .prx_req_out_ready (prx_req_out_ready),
      .prx_req_out_opcode(prx_req_out_opcode),
      .prx_req_out_addr  (prx_req_out_addr),
      .prx_req_out_txnid (prx_req_out_txnid),
      .trk_snp_out_valid (trk_snp_out_valid),
      .trk_snp_out_ready (trk_snp_out_ready),
      .trk_snp_out_opcode(trk_snp_out_opcode),
      .trk_snp_out_addr  (trk_snp_out_addr),
      .trk_snp_out_txnid (trk_snp_out_txnid),
      .trk_rsp_out_valid (trk_rsp_out_valid),
      .trk_rsp_out_ready (trk_rsp_out_ready),
      .trk_rsp_out_opcode(trk_rsp_out_opcode),
      .trk_rsp_out_txnid (trk_rsp_out_txnid),
      .trk_rsp_out_dbid  (trk_rsp_out_dbid),
      .trk_rsp_out_state (trk_rsp_out_state),
      .trk_rsp_out_err   (trk_rsp_out_err),
      .se_miss_valid     (se_miss_valid),
      .se_miss_txnid     (se_miss_txnid),
      .fab_miss_room     (fab_miss_room),
      .fab_rsp_pause     (fab_rsp_pause),
      .se_rsp_out_valid  (se_rsp_out_valid),
      .se_rsp_out_ready  (se_rsp_out_ready),
      .se_rsp_out_opcode (se_rsp_out_opcode),
      .se_rsp_out_txnid  (se_rsp_out_txnid),
      .se_rsp_out_dbid   (se_rsp_out_dbid),
      .se_rsp_out_state  (se_rsp_out_state),
      .se_rsp_out_err    (se_rsp_out_err),
      .prx_rsp_out_valid (prx_rsp_out_valid),
      .prx_rsp_out_ready (prx_rsp_out_ready),
      .prx_rsp_out_opcode(prx_rsp_out_opcode),
      .prx_rsp_out_txnid (prx_rsp_out_txnid),
      .prx_rsp_out_dbid  (prx_rsp_out_dbid),
      .prx_rsp_out_state (prx_rsp_out_state),
      .prx_rsp_out_err   (prx_rsp_out_err),
      .prx_rsp_out_entry (prx_rsp_out_entry),
      .trk_dat_out_valid (trk_dat_out_valid),
      .trk_dat_out_ready (trk_dat_out_ready),
      .trk_dat_out_opcode(trk_dat_out_opcode),
      .trk_dat_out_txnid (trk_dat_out_txnid),
      .trk_dat_out_dbid  (trk_dat_out_dbid),
      .trk_dat_out_state (trk_dat_out_state),
      .trk_dat_out_dirty (trk_dat_out_dirty),
      .trk_dat_out_err   (trk_dat_out_err),
      .trk_dat_out_data  (trk_dat_out_data),
      .se_dat_out_valid  (se_dat_out_valid),
      .se_dat_out_ready  (se_dat_out_ready),
      .se_dat_out_opcode (se_dat_out_opcode),
      .se_dat_out_txnid  (se_dat_out_txnid),
      .se_dat_out_dbid   (se_dat_out_dbid),
      .se_dat_out_state  (se_dat_out_state),
      .se_dat_out_dirty  (se_dat_out_dirty),
      .se_dat_out_err    (se_dat_out_err),
      .se_dat_out_data   (se_dat_out_data),
      .prx_dat_out_valid (prx_dat_out_valid),
      .prx_dat_out_ready (prx_dat_out_ready),
      .prx_dat_out_opcode(prx_dat_out_opcode),
      .prx_dat_out_txnid (prx_dat_out_txnid),
      .prx_dat_out_dbid  (prx_dat_out_dbid),
      .prx_dat_out_state (prx_dat_out_state),
      .prx_dat_out_dirty (prx_dat_out_dirty),
      .prx_dat_out_err   (prx_dat_out_err),
      .prx_dat_out_data  (prx_dat_out_data),
      .fab_ack_sent_valid(fab_ack_sent_valid),
      .fab_ack_sent_entry(fab_ack_sent_entry),
      .fab_wd_sent_valid (fab_wd_sent_valid),
      .fab_wd_sent_entry (fab_wd_sent_entry),
      .fab_err_valid     (fab_err_valid),
      .fab_err_kind      (fab_err_kind),
      .fab_err_addr      (fab_err_addr),
      .fab_err_id        (fab_err_id)
  );

  // Merged receive streams
  wire         prx_lrx_req_valid;
  wire         prx_lrx_req_ready;
  wire [127:0] prx_lrx_req_hdr;
  wire [511:0] prx_lrx_req_data;
  wire [  1:0] prx_lrx_req_link;
  wire         prx_lrx_ack_valid;
  wire         prx_lrx_ack_ready;
  wire [127:0] prx_lrx_ack_hdr;
  wire [  1:0] prx_lrx_ack_link;
  wire         trk_lrx_snp_valid;
  wire         trk_lrx_snp_ready;
  wire [127:0] trk_lrx_snp_hdr;
  wire [  1:0] trk_lrx_snp_link;
  wire         trk_lrx_rsp_valid;
  wire         trk_lrx_rsp_ready;
  wire [127:0] trk_lrx_rsp_hdr;
  wire [  1:0] trk_lrx_rsp_link;
  wire         trk_lrx_dat_valid;
  wire         trk_lrx_dat_ready;
  wire [127:0] trk_lrx_dat_hdr;
  wire [511:0] trk_lrx_dat_data;
  wire [  1:0] trk_lrx_dat_link;
  wire         se_lrx_rsp_valid;
  wire         se_lrx_rsp_ready;
  wire [127:0] se_lrx_rsp_hdr;
  wire [  1:0] se_lrx_rsp_link;
  wire         se_lrx_dat_valid;
  wire         se_lrx_dat_ready;
  wire [127:0] se_lrx_dat_hdr;
  wire [511:0] se_lrx_dat_data;
  wire [  1:0] se_lrx_dat_link;

  mcb_bridge_rx_route #(
      .NUM_LINKS(NUM_LINKS)
  ) u_rx_route (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .lrx_req_valid    (lrx_req_valid),
      .lrx_req_ready    (lrx_req_ready),
      .lrx_req_hdr      (lrx_req_hdr),
      .lrx_req_data     (lrx_req_data),
      .lrx_snp_valid    (lrx_snp_valid),
      .lrx_snp_ready    (lrx_snp_ready),
      .lrx_snp_hdr      (lrx_snp_hdr),
      .lrx_rsp_valid    (lrx_rsp_valid),
      .lrx_rsp_ready    (lrx_rsp_ready),
      .lrx_rsp_hdr      (lrx_rsp_hdr),
      .lrx_dat_valid    (lrx_dat_valid),
      .lrx_dat_ready    (lrx_dat_ready),
      .lrx_dat_hdr      (lrx_dat_hdr),
      .lrx_dat_data     (lrx_dat_data),
      .prx_lrx_req_valid(prx_lrx_req_valid),
      .prx_lrx_req_ready(prx_lrx_req_ready),
      .prx_lrx_req_hdr  (prx_lrx_req_hdr),
      .prx_lrx_req_data (prx_lrx_req_data),
      .prx_lrx_req_link (prx_lrx_req_link),
      .prx_lrx_ack_valid(prx_lrx_ack_valid),
      .prx_lrx_ack_ready(prx_lrx_ack_ready),
      .prx_lrx_ack_hdr  (prx_lrx_ack_hdr),
      .prx_lrx_ack_link (prx_lrx_ack_link),
      .trk_lrx_snp_valid(trk_lrx_snp_valid),
      .trk_lrx_snp_ready(trk_lrx_snp_ready),
      .trk_lrx_snp_hdr  (trk_lrx_snp_hdr),
      .trk_lrx_snp_link (trk_lrx_snp_link),
      .trk_lrx_rsp_valid(trk_lrx_rsp_valid),
      .trk_lrx_rsp_ready(trk_lrx_rsp_ready),
      .trk_lrx_rsp_hdr  (trk_lrx_rsp_hdr),
      .trk_lrx_rsp_link (trk_lrx_rsp_link),
      .trk_lrx_dat_valid(trk_lrx_dat_valid),
      .trk_lrx_dat_ready(trk_lrx_dat_ready),
      .trk_lrx_dat_hdr  (trk_lrx_dat_hdr),
      .trk_lrx_dat_data (trk_lrx_dat_data),
      .trk_lrx_dat_link (trk_lrx_dat_link),
      .se_lrx_rsp_valid (se_lrx_rsp_valid),
      .se_lrx_rsp_ready (se_lrx_rsp_ready),
      .se_lrx_rsp_hdr   (se_lrx_rsp_hdr),
      .se_lrx_rsp_link  (se_lrx_rsp_link),
      .se_lrx_dat_valid (se_lrx_dat_valid),
      .se_lrx_dat_ready (se_lrx_dat_ready),
      .se_lrx_dat_hdr   (se_lrx_dat_hdr),
      .se_lrx_dat_data  (se_lrx_dat_data),
      .se_lrx_dat_link  (se_lrx_dat_link)
  );

  // Unit transmit streams
  wire [       NUM_LINKS-1:0] trk_ltx_req_valid;
  wire [       NUM_LINKS-1:0] trk_ltx_req_ready;
  wire [ NUM_LINKS*HDR_W-1:0] trk_ltx_req_hdr;
  wire [NUM_LINKS*LINE_W-1:0] trk_ltx_req_data;
  wire                        trk_ltx_rsp_valid;
  wire                        trk_ltx_rsp_ready;
  wire [               127:0] trk_ltx_rsp_hdr;
  wire [                 1:0] trk_ltx_rsp_link;
  wire                        trk_ltx_dat_valid;
  wire                        trk_ltx_dat_ready;
  wire [               127:0] trk_ltx_dat_hdr;
  wire [               511:0] trk_ltx_dat_data;
  wire [                 1:0] trk_ltx_dat_link;
  wire                        prx_ltx_rsp_valid;
  wire                        prx_ltx_rsp_ready;
  wire [               127:0] prx_ltx_rsp_hdr;
  wire [                 1:0] prx_ltx_rsp_link;
  wire                        prx_ltx_dat_valid;
  wire                        prx_ltx_dat_ready;
  wire [               127:0] prx_ltx_dat_hdr;
  wire [               511:0] prx_ltx_dat_data;
  wire [                 1:0] prx_ltx_dat_link;
  wire                        se_ltx_snp_valid;
  wire                        se_ltx_snp_ready;
  wire [               127:0] se_ltx_snp_hdr;
  wire [                 1:0] se_ltx_snp_link;

  mcb_bridge_tx_route #(
      .NUM_LINKS(NUM_LINKS)
  ) u_tx_route (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .trk_ltx_req_valid(trk_ltx_req_valid),
      .trk_ltx_req_ready(trk_ltx_req_ready),
      .trk_ltx_req_hdr  (trk_ltx_req_hdr),
      .trk_ltx_req_data (trk_ltx_req_data),
      .trk_ltx_rsp_valid(trk_ltx_rsp_valid),
      .trk_ltx_rsp_ready(trk_ltx_rsp_ready),
      .trk_ltx_rsp_hdr  (trk_ltx_rsp_hdr),
      .trk_ltx_rsp_link (trk_ltx_rsp_link),
      .trk_ltx_dat_valid(trk_ltx_dat_valid),
      .trk_ltx_dat_ready(trk_ltx_dat_ready),
      .trk_ltx_dat_hdr  (trk_ltx_dat_hdr),
      .trk_ltx_dat_data (trk_ltx_dat_data),
      .trk_ltx_dat_link (trk_ltx_dat_link),
      .prx_ltx_rsp_valid(prx_ltx_rsp_valid),
      .prx_ltx_rsp_ready(prx_ltx_rsp_ready),
      .prx_ltx_rsp_hdr  (prx_ltx_rsp_hdr),
      .prx_ltx_rsp_link (prx_ltx_rsp_link),
      .prx_ltx_dat_valid(prx_ltx_dat_valid),
      .prx_ltx_dat_ready(prx_ltx_dat_ready),
      .prx_ltx_dat_hdr  (prx_ltx_dat_hdr),
      .prx_ltx_dat_data (prx_ltx_dat_data),
      .prx_ltx_dat_link (prx_ltx_dat_link),
      .se_ltx_snp_valid (se_ltx_snp_valid),
      .se_ltx_snp_ready (se_ltx_snp_ready),
      .se_ltx_snp_hdr   (se_ltx_snp_hdr),
      .se_ltx_snp_link  (se_ltx_snp_link),
      .ltx_req_valid    (ltx_req_valid),
      .ltx_req_ready    (ltx_req_ready),
      .ltx_req_hdr      (ltx_req_hdr),
      .ltx_req_data     (ltx_req_data),
      .ltx_snp_valid    (ltx_snp_valid),
      .ltx_snp_ready    (ltx_snp_ready),
      .ltx_snp_hdr      (ltx_snp_hdr),
      .ltx_rsp_valid    (ltx_rsp_valid),
      .ltx_rsp_ready    (ltx_rsp_ready),
      .ltx_rsp_hdr      (ltx_rsp_hdr),
      .ltx_dat_valid    (ltx_dat_valid),
      .ltx_dat_ready    (ltx_dat_ready),
      .ltx_dat_hdr      (ltx_dat_hdr),
      .ltx_dat_data     (ltx_dat_data)
  );

  // Proxy and filter
  wire                           flt_req_valid;
  wire                           flt_req_ready;
  wire [                    1:0] flt_req_op;
  wire [                   47:0] flt_req_addr;
  wire [                    7:0] flt_req_tag;
  wire [         PRESENCE_W-1:0] flt_req_set_mask;
  wire [         PRESENCE_W-1:0] flt_req_clear_mask;
  wire                           flt_req_u_write;
  wire                           flt_req_u_value;
  wire                           flt_req_mark;
  wire                           flt_req_unmark;
  wire                           flt_check_valid;
  wire [$clog2(FILTER_SETS)-1:0] flt_check_set;
  wire [                    7:0] flt_check_tag;
  wire                           prx_victim_block;
  wire                           flt_rsp_valid;
  wire [                    7:0] flt_rsp_tag;
  wire [                    1:0] flt_rsp_status;
  wire [         PRESENCE_W-1:0] flt_rsp_presence;
  wire                           flt_rsp_u;
  wire [                   47:0] flt_rsp_victim_addr;
  wire [         PRESENCE_W-1:0] flt_rsp_victim_presence;
  wire                           flt_rsp_victim_u;
  wire                           flt_free_valid;
  wire [                    7:0] flt_free_tag;

  // Snoop engine and filter
  wire                           se_lk_valid;
  wire [                   47:0] se_lk_addr;
  wire                           flt_lk_hit;
  wire [         PRESENCE_W-1:0] flt_lk_presence;
  wire                           flt_lk_u;
  wire                           flt_lk_victim;
  wire                           flt_lk_pause;
  wire                           se_up_valid;
  wire                           se_up_ready;
  wire [                   47:0] se_up_addr;
  wire [         PRESENCE_W-1:0] se_up_clear_mask;
  wire [         PRESENCE_W-1:0] se_up_set_mask;
  wire                           se_up_u_write;
  wire                           se_up_u_value;

  // Proxy and snoop engine
  wire                           se_req_valid;
  wire                           se_req_ready;
  wire [                    1:0] se_req_kind;
  wire [                   47:0] se_req_addr;
  wire [         PRESENCE_W-1:0] se_req_targets;
  wire [                    1:0] se_req_fwd_link;
  wire [                    9:0] se_req_fwd_txnid;
  wire [                    6:0] se_req_entry;
  wire                           se_done_valid;
  wire [                    6:0] se_done_entry;
  wire                           se_done_fwd_sent;
  wire [                    1:0] se_done_fwd_socket;
  wire                           se_done_dirty;
  wire                           se_done_data_valid;
  wire [                  511:0] se_done_data;
  wire                           se_cam_valid;
  wire [                   47:0] se_cam_addr;
  wire                           prx_cam_busy;
  wire [         PRESENCE_W-1:0] prx_cam_home;
  wire [         PRESENCE_W-1:0] prx_cam_wb;
  wire [       PRESENCE_W*7-1:0] prx_cam_wb_entry;
  wire [         PRESENCE_W-1:0] prx_cam_grant;
  wire                           prx_cam_wb_home;
  wire                           prx_cam_write;
  wire [         PRESENCE_W-1:0] prx_cam_write_clear;
  wire                           se_wb_take_valid;
  wire [                    6:0] se_wb_take_entry;
  wire                           prx_wb_data_valid;
  wire [                  511:0] prx_wb_data;
  wire [                   47:0] prx_sq_addr;
  wire                           se_sq_hit;
  wire                           prx_grant_free_valid;
  wire [                   47:0] prx_grant_free_addr;
  wire [                    1:0] prx_grant_free_link;
  wire                           prx_wb_done_valid;
  wire [                   47:0] prx_wb_done_addr;
  wire                           prx_busy_end_valid;
  wire [                   47:0] prx_busy_end_addr;
  wire                           prx_release_valid;
  wire [                   47:0] prx_release_addr;
  wire                           se_local_done_valid;
  wire [                   47:0] se_local_done_addr;
  wire [         PRESENCE_W-1:0] se_local_done_clear;

  // Unit error reports, one slot for each error a unit can find in a cycle
  wire [                    6:0] trk_err_valid;
  wire [                   27:0] trk_err_kind;
  wire [                  335:0] trk_err_addr;
  wire [                   69:0] trk_err_id;
  wire [                   13:0] trk_err_link;
  wire [                    5:0] prx_err_valid;
  wire [                   23:0] prx_err_kind;
  wire [                  287:0] prx_err_addr;
  wire [                   59:0] prx_err_id;
  wire [                   11:0] prx_err_link;
  wire [                    2:0] se_err_valid;
  wire [                   11:0] se_err_kind;
  wire [                  143:0] se_err_addr;
  wire [                   29:0] se_err_id;
  wire [                    5:0] se_err_link;

  // Filter presence drop on link-down
  wire                           drop_valid;
  wire [                    1:0] drop_link;

  // Comps taken by the die
  wire                           die_comp_taken;

  assign die_comp_taken = die_rsp_out_valid && die_rsp_out_ready &&
      (die_rsp_out_opcode == MCB_DRSP_COMP);

  // Outbound tracker
  mcb_out_tracker #(
      .NUM_LINKS   (NUM_LINKS),
      .ENTRIES     (TRACKER_ENTRIES),
      .RSNP_ENTRIES(RSNP_ENTRIES)
  ) u_tracker (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .cfg_socket_id     (cfg_socket_id),
      .link_up           (link_up),
      .link_down         (link_down),
      .trk_req_valid     (trk_req_valid),
      .trk_req_ready     (trk_req_ready),
      .trk_req_opcode    (trk_req_opcode),
      .trk_req_addr      (trk_req_addr),
      .trk_req_txnid     (trk_req_txnid),
      .trk_req_link      (trk_req_link),
      .trk_req_next_addr (trk_req_next_addr),
      .trk_req_next_wb   (trk_req_next_wb),
      .trk_req_given     (trk_req_given),
      .trk_give_valid    (trk_give_valid),
      .trk_give_addr     (trk_give_addr),
      .trk_req_link_full (trk_req_link_full),
      .trk_rsp_in_valid  (trk_rsp_in_valid),
      .trk_rsp_in_ready  (trk_rsp_in_ready),
      .trk_rsp_in_opcode (trk_rsp_in_opcode),
      .trk_rsp_in_txnid  (trk_rsp_in_txnid),
      .trk_rsp_in_dbid   (trk_rsp_in_dbid),
      .trk_rsp_in_state  (trk_rsp_in_state),
      .trk_rsp_in_err    (trk_rsp_in_err),
      .trk_dat_in_valid  (trk_dat_in_valid),
      .trk_dat_in_ready  (trk_dat_in_ready),
      .trk_dat_in_opcode (trk_dat_in_opcode),
      .trk_dat_in_txnid  (trk_dat_in_txnid),
      .trk_dat_in_dbid   (trk_dat_in_dbid),
      .trk_dat_in_state  (trk_dat_in_state),
      .trk_dat_in_dirty  (trk_dat_in_dirty),
      .trk_dat_in_err    (trk_dat_in_err),
      .trk_dat_in_data   (trk_dat_in_data),
      .trk_rsp_out_valid (trk_rsp_out_valid),
      .trk_rsp_out_ready (trk_rsp_out_ready),
      .trk_rsp_out_opcode(trk_rsp_out_opcode),
      .trk_rsp_out_txnid (trk_rsp_out_txnid),
      .trk_rsp_out_dbid  (trk_rsp_out_dbid),
      .trk_rsp_out_state (trk_rsp_out_state),
      .trk_rsp_out_err   (trk_rsp_out_err),
      .trk_die_comp_valid(die_comp_taken),
      .trk_die_comp_dbid (die_rsp_out_dbid),
      .trk_dat_out_valid (trk_dat_out_valid),
      .trk_dat_out_ready (trk_dat_out_ready),
      .trk_dat_out_opcode(trk_dat_out_opcode),
      .trk_dat_out_txnid (trk_dat_out_txnid),
      .trk_dat_out_dbid  (trk_dat_out_dbid),
      .trk_dat_out_state (trk_dat_out_state),
      .trk_dat_out_dirty (trk_dat_out_dirty),
      .trk_dat_out_err   (trk_dat_out_err),
      .trk_dat_out_data  (trk_dat_out_data),
      .trk_snp_out_valid (trk_snp_out_valid),
      .trk_snp_out_ready (trk_snp_out_ready),
      .trk_snp_out_opcode(trk_snp_out_opcode),
      .trk_snp_out_addr  (trk_snp_out_addr),
      .trk_snp_out_txnid (trk_snp_out_txnid),
      .lrx_rsp_valid     (trk_lrx_rsp_valid),
      .lrx_rsp_ready     (trk_lrx_rsp_ready),
      .lrx_rsp_hdr       (trk_lrx_rsp_hdr),
      .lrx_rsp_link      (trk_lrx_rsp_link),
      .lrx_dat_valid     (trk_lrx_dat_valid),
      .lrx_dat_ready     (trk_lrx_dat_ready),
      .lrx_dat_hdr       (trk_lrx_dat_hdr),
      .lrx_dat_data      (trk_lrx_dat_data),
      .lrx_dat_link      (trk_lrx_dat_link),
      .lrx_snp_valid     (trk_lrx_snp_valid),
      .lrx_snp_ready     (trk_lrx_snp_ready),
      .lrx_snp_hdr       (trk_lrx_snp_hdr),
      .lrx_snp_link      (trk_lrx_snp_link),
      .ltx_req_valid     (trk_ltx_req_valid),
      .ltx_req_ready     (trk_ltx_req_ready),
      .ltx_req_hdr       (trk_ltx_req_hdr),
      .ltx_req_data      (trk_ltx_req_data),
      .ltx_rsp_valid     (trk_ltx_rsp_valid),
      .ltx_rsp_ready     (trk_ltx_rsp_ready),
      .ltx_rsp_hdr       (trk_ltx_rsp_hdr),
      .ltx_rsp_link      (trk_ltx_rsp_link),
      .ltx_dat_valid     (trk_ltx_dat_valid),
      .ltx_dat_ready     (trk_ltx_dat_ready),
      .ltx_dat_hdr       (trk_ltx_dat_hdr),
      .ltx_dat_data      (trk_ltx_dat_data),
      .ltx_dat_link      (trk_ltx_dat_link),
      .snp_credit_free   (snp_credit_free),
      .err_valid         (trk_err_valid),
      .err_kind          (trk_err_kind),
      .err_addr          (trk_err_addr),
      .err_id            (trk_err_id),
      .err_link          (trk_err_link)
  );

  // Inbound proxy
  mcb_in_proxy #(
      .NUM_LINKS    (NUM_LINKS),
      .PRESENCE_W   (PRESENCE_W),
      .ENTRIES      (PROXY_ENTRIES),
      .GRANT_ENTRIES(GRANT_ENTRIES),
      .FILTER_SETS  (FILTER_SETS)
  ) u_proxy (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .cfg_socket_id          (cfg_socket_id),
      .link_down              (link_down),
      .die_req_out_taken      (die_req_out_valid && die_req_out_ready),
      .lrx_req_valid          (prx_lrx_req_valid),
      .lrx_req_ready          (prx_lrx_req_ready),
      .lrx_req_hdr            (prx_lrx_req_hdr),
      .lrx_req_data           (prx_lrx_req_data),
      .lrx_req_link           (prx_lrx_req_link),
      .lrx_ack_valid          (prx_lrx_ack_valid),
      .lrx_ack_ready          (prx_lrx_ack_ready),
      .lrx_ack_hdr            (prx_lrx_ack_hdr),
      .lrx_ack_link           (prx_lrx_ack_link),
      .ltx_rsp_valid          (prx_ltx_rsp_valid),
      .ltx_rsp_ready          (prx_ltx_rsp_ready),
      .ltx_rsp_hdr            (prx_ltx_rsp_hdr),
      .ltx_rsp_link           (prx_ltx_rsp_link),
      .ltx_dat_valid          (prx_ltx_dat_valid),
      .ltx_dat_ready          (prx_ltx_dat_ready),
      .ltx_dat_hdr            (prx_ltx_dat_hdr),
      .ltx_dat_data           (prx_ltx_dat_data),
      .ltx_dat_link           (prx_ltx_dat_link),
      .req_credit_free        (req_credit_free),
      .prx_req_out_valid      (prx_req_out_valid),
      .prx_req_out_ready      (prx_req_out_ready),
      .prx_req_out_opcode     (prx_req_out_opcode),
      .prx_req_out_addr       (prx_req_out_addr),
      .prx_req_out_txnid      (prx_req_out_txnid),
      .prx_rsp_out_valid      (prx_rsp_out_valid),
      .prx_rsp_out_ready      (prx_rsp_out_ready),
      .prx_rsp_out_opcode     (prx_rsp_out_opcode),
      .prx_rsp_out_txnid      (prx_rsp_out_txnid),
      .prx_rsp_out_dbid       (prx_rsp_out_dbid),
      .prx_rsp_out_state      (prx_rsp_out_state),
      .prx_rsp_out_err        (prx_rsp_out_err),
      .prx_rsp_out_entry      (prx_rsp_out_entry),
      .fab_ack_sent_valid     (fab_ack_sent_valid),
      .fab_ack_sent_entry     (fab_ack_sent_entry),
      .prx_dat_out_valid      (prx_dat_out_valid),
      .prx_dat_out_ready      (prx_dat_out_ready),
      .prx_dat_out_opcode     (prx_dat_out_opcode),
      .prx_dat_out_txnid      (prx_dat_out_txnid),
      .prx_dat_out_dbid       (prx_dat_out_dbid),
      .prx_dat_out_state      (prx_dat_out_state),
      .prx_dat_out_dirty      (prx_dat_out_dirty),
      .prx_dat_out_err        (prx_dat_out_err),
      .prx_dat_out_data       (prx_dat_out_data),
      .fab_wd_sent_valid      (fab_wd_sent_valid),
      .fab_wd_sent_entry      (fab_wd_sent_entry),
      .prx_rsp_in_valid       (prx_rsp_in_valid),
      .prx_rsp_in_ready       (prx_rsp_in_ready),
      .prx_rsp_in_opcode      (prx_rsp_in_opcode),
      .prx_rsp_in_txnid       (prx_rsp_in_txnid),
      .prx_rsp_in_dbid        (prx_rsp_in_dbid),
      .prx_rsp_in_state       (prx_rsp_in_state),
      .prx_rsp_in_err         (prx_rsp_in_err),
      .prx_dat_in_valid       (prx_dat_in_valid),
      .prx_dat_in_ready       (prx_dat_in_ready),
      .prx_dat_in_opcode      (prx_dat_in_opcode),
      .prx_dat_in_txnid       (prx_dat_in_txnid),
      .prx_dat_in_dbid        (prx_dat_in_dbid),
      .prx_dat_in_state       (prx_dat_in_state),
      .prx_dat_in_dirty       (prx_dat_in_dirty),
      .prx_dat_in_err         (prx_dat_in_err),
      .prx_dat_in_data        (prx_dat_in_data),
      .flt_req_valid          (flt_req_valid),
      .flt_req_ready          (flt_req_ready),
      .flt_req_op             (flt_req_op),
      .flt_req_addr           (flt_req_addr),
      .flt_req_tag            (flt_req_tag),
      .flt_req_set_mask       (flt_req_set_mask),
      .flt_req_clear_mask     (flt_req_clear_mask),
      .flt_req_u_write        (flt_req_u_write),
      .flt_req_u_value        (flt_req_u_value),
      .flt_req_mark           (flt_req_mark),
      .flt_req_unmark         (flt_req_unmark),
      .flt_check_valid        (flt_check_valid),
      .flt_check_set          (flt_check_set),
      .flt_check_tag          (flt_check_tag),
      .prx_victim_block       (prx_victim_block),
      .flt_rsp_valid          (flt_rsp_valid),
      .flt_rsp_tag            (flt_rsp_tag),
      .flt_rsp_status         (flt_rsp_status),
      .flt_rsp_presence       (flt_rsp_presence),
      .flt_rsp_u              (flt_rsp_u),
      .flt_rsp_victim_addr    (flt_rsp_victim_addr),
      .flt_rsp_victim_presence(flt_rsp_victim_presence),
      .flt_rsp_victim_u       (flt_rsp_victim_u),
      .flt_free_valid         (flt_free_valid),
      .flt_free_tag           (flt_free_tag),
      .se_req_valid           (se_req_valid),
      .se_req_ready           (se_req_ready),
      .se_req_kind            (se_req_kind),
      .se_req_addr            (se_req_addr),
      .se_req_targets         (se_req_targets),
      .se_req_fwd_link        (se_req_fwd_link),
      .se_req_fwd_txnid       (se_req_fwd_txnid),
      .se_req_entry           (se_req_entry),
      .se_done_valid          (se_done_valid),
      .se_done_entry          (se_done_entry),
      .se_done_fwd_sent       (se_done_fwd_sent),
      .se_done_fwd_socket     (se_done_fwd_socket),
      .se_done_dirty          (se_done_dirty),
      .se_done_data_valid     (se_done_data_valid),
      .se_done_data           (se_done_data),
      .se_cam_valid           (se_cam_valid),
      .se_cam_addr            (se_cam_addr),
      .prx_cam_busy           (prx_cam_busy),
      .prx_cam_home           (prx_cam_home),
      .prx_cam_wb             (prx_cam_wb),
      .prx_cam_wb_entry       (prx_cam_wb_entry),
      .prx_cam_grant          (prx_cam_grant),
      .prx_cam_wb_home        (prx_cam_wb_home),
      .prx_cam_write          (prx_cam_write),
      .prx_cam_write_clear    (prx_cam_write_clear),
      .se_wb_take_valid       (se_wb_take_valid),
      .se_wb_take_entry       (se_wb_take_entry),
      .prx_wb_data_valid      (prx_wb_data_valid),
      .prx_wb_data            (prx_wb_data),
      .prx_sq_addr            (prx_sq_addr),
      .se_sq_hit              (se_sq_hit),
      .prx_grant_free_valid   (prx_grant_free_valid),
      .prx_grant_free_addr    (prx_grant_free_addr),
      .prx_grant_free_link    (prx_grant_free_link),
      .prx_wb_done_valid      (prx_wb_done_valid),
      .prx_wb_done_addr       (prx_wb_done_addr),
      .prx_busy_end_valid     (prx_busy_end_valid),
      .prx_busy_end_addr      (prx_busy_end_addr),
      .prx_release_valid      (prx_release_valid),
      .prx_release_addr       (prx_release_addr),
      .se_local_done_valid    (se_local_done_valid),
      .se_local_done_addr     (se_local_done_addr),
      .se_local_done_clear    (se_local_done_clear),
      .err_valid              (prx_err_valid),
      .err_kind               (prx_err_kind),
      .err_addr               (prx_err_addr),
      .err_id                 (prx_err_id),
      .err_link               (prx_err_link)
  );

  // Remote-sharer filter
  mcb_filter_top #(
      .PRESENCE_W(PRESENCE_W),
      .SETS      (FILTER_SETS),
      .WAYS      (FILTER_WAYS)
  ) u_filter (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .flt_req_valid          (flt_req_valid),
      .flt_req_ready          (flt_req_ready),
      .flt_req_op             (flt_req_op),
      .flt_req_addr           (flt_req_addr),
      .flt_req_tag            (flt_req_tag),
      .flt_req_set_mask       (flt_req_set_mask),
      .flt_req_clear_mask     (flt_req_clear_mask),
      .flt_req_u_write        (flt_req_u_write),
      .flt_req_u_value        (flt_req_u_value),
      .flt_req_mark           (flt_req_mark),
      .flt_req_unmark         (flt_req_unmark),
      .flt_check_valid        (flt_check_valid),
      .flt_check_set          (flt_check_set),
      .flt_check_tag          (flt_check_tag),
      .prx_victim_block       (prx_victim_block),
      .flt_rsp_valid          (flt_rsp_valid),
      .flt_rsp_tag            (flt_rsp_tag),
      .flt_rsp_status         (flt_rsp_status),
      .flt_rsp_presence       (flt_rsp_presence),
      .flt_rsp_u              (flt_rsp_u),
      .flt_rsp_victim_addr    (flt_rsp_victim_addr),
      .flt_rsp_victim_presence(flt_rsp_victim_presence),
      .flt_rsp_victim_u       (flt_rsp_victim_u),
      .flt_free_valid         (flt_free_valid),
      .flt_free_tag           (flt_free_tag),
      .se_lk_valid            (se_lk_valid),
      .se_lk_addr             (se_lk_addr),
      .flt_lk_hit             (flt_lk_hit),
      .flt_lk_presence        (flt_lk_presence),
      .flt_lk_u               (flt_lk_u),
      .flt_lk_victim          (flt_lk_victim),
      .flt_lk_pause           (flt_lk_pause),
      .se_up_valid            (se_up_valid),
      .se_up_ready            (se_up_ready),
      .se_up_addr             (se_up_addr),
      .se_up_clear_mask       (se_up_clear_mask),
      .se_up_set_mask         (se_up_set_mask),
      .se_up_u_write          (se_up_u_write),
      .se_up_u_value          (se_up_u_value),
      .drop_valid             (drop_valid),
      .drop_link              (drop_link)
  );

  // Snoop engine
  mcb_snoop_engine #(
      .NUM_LINKS (NUM_LINKS),
      .PRESENCE_W(PRESENCE_W),
      .ENTRIES   (SNOOP_ENTRIES),
      .RESERVED  (SNOOP_RESERVED)
  ) u_snoop (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .cfg_socket_id       (cfg_socket_id),
      .link_down           (link_down),
      .se_snp_in_valid     (se_snp_in_valid),
      .se_snp_in_ready     (se_snp_in_ready),
      .se_snp_hold         (se_snp_hold),
      .se_snp_in_opcode    (se_snp_in_opcode),
      .se_snp_in_addr      (se_snp_in_addr),
      .se_snp_in_txnid     (se_snp_in_txnid),
      .se_miss_valid       (se_miss_valid),
      .se_miss_txnid       (se_miss_txnid),
      .fab_miss_room       (fab_miss_room),
      .fab_rsp_pause       (fab_rsp_pause),
      .se_rsp_out_valid    (se_rsp_out_valid),
      .se_rsp_out_ready    (se_rsp_out_ready),
      .se_rsp_out_opcode   (se_rsp_out_opcode),
      .se_rsp_out_txnid    (se_rsp_out_txnid),
      .se_rsp_out_dbid     (se_rsp_out_dbid),
      .se_rsp_out_state    (se_rsp_out_state),
      .se_rsp_out_err      (se_rsp_out_err),
      .se_dat_out_valid    (se_dat_out_valid),
      .se_dat_out_ready    (se_dat_out_ready),
      .se_dat_out_opcode   (se_dat_out_opcode),
      .se_dat_out_txnid    (se_dat_out_txnid),
      .se_dat_out_dbid     (se_dat_out_dbid),
      .se_dat_out_state    (se_dat_out_state),
      .se_dat_out_dirty    (se_dat_out_dirty),
      .se_dat_out_err      (se_dat_out_err),
      .se_dat_out_data     (se_dat_out_data),
      .se_lk_valid         (se_lk_valid),
      .se_lk_addr          (se_lk_addr),
      .flt_lk_pause        (flt_lk_pause),
      .flt_lk_hit          (flt_lk_hit),
      .flt_lk_presence     (flt_lk_presence),
      .flt_lk_u            (flt_lk_u),
      .flt_lk_victim       (flt_lk_victim),
      .se_up_valid         (se_up_valid),
      .se_up_ready         (se_up_ready),
      .se_up_addr          (se_up_addr),
      .se_up_clear_mask    (se_up_clear_mask),
      .se_up_set_mask      (se_up_set_mask),
      .se_up_u_write       (se_up_u_write),
      .se_up_u_value       (se_up_u_value),
      .se_cam_valid        (se_cam_valid),
      .se_cam_addr         (se_cam_addr),
      .prx_cam_busy        (prx_cam_busy),
      .prx_cam_home        (prx_cam_home),
      .prx_cam_wb          (prx_cam_wb),
      .prx_cam_wb_entry    (prx_cam_wb_entry),
      .prx_cam_grant       (prx_cam_grant),
      .prx_cam_wb_home     (prx_cam_wb_home),
      .prx_cam_write       (prx_cam_write),
      .prx_cam_write_clear (prx_cam_write_clear),
      .se_wb_take_valid    (se_wb_take_valid),
      .se_wb_take_entry    (se_wb_take_entry),
      .prx_wb_data_valid   (prx_wb_data_valid),
      .prx_wb_data         (prx_wb_data),
      .prx_sq_addr         (prx_sq_addr),
      .se_sq_hit           (se_sq_hit),
      .prx_grant_free_valid(prx_grant_free_valid),
      .prx_grant_free_addr (prx_grant_free_addr),
      .prx_grant_free_link (prx_grant_free_link),
      .prx_wb_done_valid   (prx_wb_done_valid),
      .prx_wb_done_addr    (prx_wb_done_addr),
      .prx_busy_end_valid  (prx_busy_end_valid),
      .prx_busy_end_addr   (prx_busy_end_addr),
      .prx_release_valid   (prx_release_valid),
      .prx_release_addr    (prx_release_addr),
      .se_local_done_valid (se_local_done_valid),
      .se_local_done_addr  (se_local_done_addr),
      .se_local_done_clear (se_local_done_clear),
      .se_req_valid        (se_req_valid),
      .se_req_ready        (se_req_ready),
      .se_req_kind         (se_req_kind),
      .se_req_addr         (se_req_addr),
      .se_req_targets      (se_req_targets),
      .se_req_fwd_link     (se_req_fwd_link),
      .se_req_fwd_txnid    (se_req_fwd_txnid),
      .se_req_entry        (se_req_entry),
      .se_done_valid       (se_done_valid),
      .se_done_entry       (se_done_entry),
      .se_done_fwd_sent    (se_done_fwd_sent),
      .se_done_fwd_socket  (se_done_fwd_socket),
      .se_done_dirty       (se_done_dirty),
      .se_done_data_valid  (se_done_data_valid),
      .se_done_data        (se_done_data),
      .ltx_snp_valid       (se_ltx_snp_valid),
      .ltx_snp_ready       (se_ltx_snp_ready),
      .ltx_snp_hdr         (se_ltx_snp_hdr),
      .ltx_snp_link        (se_ltx_snp_link),
      .lrx_rsp_valid       (se_lrx_rsp_valid),
      .lrx_rsp_ready       (se_lrx_rsp_ready),
      .lrx_rsp_hdr         (se_lrx_rsp_hdr),
      .lrx_rsp_link        (se_lrx_rsp_link),
      .lrx_dat_valid       (se_lrx_dat_valid),
      .lrx_dat_ready       (se_lrx_dat_ready),
      .lrx_dat_hdr         (se_lrx_dat_hdr),
      .lrx_dat_data        (se_lrx_dat_data),
      .lrx_dat_link        (se_lrx_dat_link),
      .err_valid           (se_err_valid),
      .err_kind            (se_err_kind),
      .err_addr            (se_err_addr),
      .err_id              (se_err_id),
      .err_link            (se_err_link)
  );

  // Gather error reports, units first, then seven kinds per link
  wire [ERR_SOURCES-1:0] err_valid;
  wire [ERR_SOURCES*4-1:0] err_kind;
  wire [ERR_SOURCES*48-1:0] err_addr;
  wire [ERR_SOURCES*10-1:0] err_id;
  wire [ERR_SOURCES*2-1:0] err_link;

  assign err_valid[UNIT_ERRS-1:0] = {se_err_valid, prx_err_valid, trk_err_valid, fab_err_valid};
  assign err_kind[UNIT_ERRS*KIND_W-1:0] = {se_err_kind, prx_err_kind, trk_err_kind, fab_err_kind};
  assign err_addr[UNIT_ERRS*ADDR_W-1:0] = {se_err_addr, prx_err_addr, trk_err_addr, fab_err_addr};
  assign err_id[UNIT_ERRS*TXNID_W-1:0] = {se_err_id, prx_err_id, trk_err_id, fab_err_id};
  assign err_link[UNIT_ERRS*2-1:0] = {se_err_link, prx_err_link, trk_err_link, 2'd0};

  // Link error sources
  wire [        NUM_LINKS*LINK_ERRS-1:0] link_err_valid;
  wire [ NUM_LINKS*LINK_ERRS*KIND_W-1:0] link_err_kind;
  wire [ NUM_LINKS*LINK_ERRS*ADDR_W-1:0] link_err_addr;
  wire [NUM_LINKS*LINK_ERRS*TXNID_W-1:0] link_err_id;
  wire [      NUM_LINKS*LINK_ERRS*2-1:0] link_err_link;

  assign err_valid[ERR_SOURCES-1:UNIT_ERRS] = link_err_valid;
  assign err_kind[ERR_SOURCES*KIND_W-1:UNIT_ERRS*KIND_W] = link_err_kind;
  assign err_addr[ERR_SOURCES*ADDR_W-1:UNIT_ERRS*ADDR_W] = link_err_addr;
  assign err_id[ERR_SOURCES*TXNID_W-1:UNIT_ERRS*TXNID_W] = link_err_id;
  assign err_link[ERR_SOURCES*2-1:UNIT_ERRS*2] = link_err_link;

  // Presence drops, replay-limit reports and the link error sources
  mcb_bridge_events #(
      .NUM_LINKS(NUM_LINKS),
      .LINK_ERRS(LINK_ERRS)
  ) u_events (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .link_down            (link_down),
      .link_replay_limit_hit(link_replay_limit_hit),
      .link_crc_error       (link_crc_error),
      .link_seq_error       (link_seq_error),
      .link_proto_error     (link_proto_error),
      .link_credit_error    (link_credit_error),
      .link_replay_timeout  (link_replay_timeout),
      .link_peer_reset      (link_peer_reset),
      .drop_valid           (drop_valid),
      .drop_link            (drop_link),
      .err_valid            (link_err_valid),
      .err_kind             (link_err_kind),
      .err_addr             (link_err_addr),
      .err_id               (link_err_id),
      .err_link             (link_err_link)
  );

  // Register block, status and error log
  mcb_csr #(
      .NUM_LINKS  (NUM_LINKS),
      .ERR_SOURCES(ERR_SOURCES),
      .REQ_CREDITS(PROXY_ENTRIES)
  ) u_csr (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .rst_release     (rst_release),
      .apb_psel        (apb_psel),
      .apb_penable     (apb_penable),
      .apb_pwrite      (apb_pwrite),
      .apb_paddr       (apb_paddr),
      .apb_pwdata      (apb_pwdata),
      .apb_prdata      (apb_prdata),
      .apb_pready      (apb_pready),
      .apb_pslverr     (apb_pslverr),
      .irq             (irq),
      .cfg_socket_id   (cfg_socket_id),
      .cfg_range_valid (cfg_range_valid),
      .cfg_range_base  (cfg_range_base),
      .cfg_range_limit (cfg_range_limit),
      .cfg_range_home  (cfg_range_home),
      .cfg_replay_timer(cfg_replay_timer),
      .cfg_replay_limit(cfg_replay_limit),
      .cfg_req_credits (cfg_req_credits),
      .cfg_link_enable (cfg_link_enable),
      .link_up         (link_up),
      .link_down       (link_down),
      .link_init_seen  (link_init_seen),
      .link_replay_req (link_replay_req),
      .ev_replay       (link_replay),
      .err_valid       (err_valid),
      .err_kind        (err_kind),
      .err_addr        (err_addr),
      .err_id          (err_id),
      .err_link        (err_link)
  );

endmodule
