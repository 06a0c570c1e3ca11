// Fabric port

module mcb_fabric_port #(
    parameter integer NUM_LINKS = 1
) (
    input wire clk,
    input wire rst_n,

    // Die REQ in
    input  wire        die_req_in_valid,
    output wire        die_req_in_ready,
    input  wire [ 2:0] die_req_in_opcode,
    // Line offset bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [47:0] die_req_in_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ 9:0] die_req_in_txnid,

    // Die SNP in
    input  wire        die_snp_in_valid,
    output wire        die_snp_in_ready,
    input  wire [ 1:0] die_snp_in_opcode,
    // Line offset bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [47:0] die_snp_in_addr,
    /* verilator lint_on UNUSEDSIGNAL */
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

    // Configuration
    input wire [      1:0] cfg_socket_id,
    input wire [     15:0] cfg_range_valid,
    input wire [16*42-1:0] cfg_range_base,
    input wire [16*42-1:0] cfg_range_limit,
    input wire [ 16*2-1:0] cfg_range_home,

    // Tracker requests
    output wire        trk_req_valid,
    input  wire        trk_req_ready,
    output wire [ 2:0] trk_req_opcode,
    output wire [47:0] trk_req_addr,
    output wire [ 9:0] trk_req_txnid,
    output wire [ 1:0] trk_req_link,

    // Tracker RSP and DAT in
    output wire       trk_rsp_in_valid,
    input  wire       trk_rsp_in_ready,
    output wire [1:0] trk_rsp_in_opcode,
    output wire [9:0] trk_rsp_in_txnid,
    output wire [9:0] trk_rsp_in_dbid,
    output wire [1:0] trk_rsp_in_state,
    output wire       trk_rsp_in_err,

    output wire         trk_dat_in_valid,
    input  wire         trk_dat_in_ready,
    output wire [  1:0] trk_dat_in_opcode,
    output wire [  9:0] trk_dat_in_txnid,
    output wire [  9:0] trk_dat_in_dbid,
    output wire [  1:0] trk_dat_in_state,
    output wire         trk_dat_in_dirty,
    output wire         trk_dat_in_err,
    output wire [511:0] trk_dat_in_data,

    // Proxy RSP and DAT in
    output wire       prx_rsp_in_valid,
    input  wire       prx_rsp_in_ready,
    output wire [1:0] prx_rsp_in_opcode,
    output wire [9:0] prx_rsp_in_txnid,
    output wire [9:0] prx_rsp_in_dbid,
    output wire [1:0] prx_rsp_in_state,
    output wire       prx_rsp_in_err,

    output wire         prx_dat_in_valid,
    input  wire         prx_dat_in_ready,
    output wire [  1:0] prx_dat_in_opcode,
    output wire [  9:0] prx_dat_in_txnid,
    output wire [  9:0] prx_dat_in_dbid,
    output wire [  1:0] prx_dat_in_state,
    output wire         prx_dat_in_dirty,
    output wire         prx_dat_in_err,
    output wire [511:0] prx_dat_in_data,

    // Snoop engine SNP in
    output wire        se_snp_in_valid,
    input  wire        se_snp_in_ready,
    output wire [ 1:0] se_snp_in_opcode,
    output wire [47:0] se_snp_in_addr,
    output wire [ 9:0] se_snp_in_txnid,

    // Proxy REQ out
    input  wire        prx_req_out_valid,
    output wire        prx_req_out_ready,
    input  wire [ 2:0] prx_req_out_opcode,
    input  wire [47:0] prx_req_out_addr,
    input  wire [ 9:0] prx_req_out_txnid,

    // Tracker SNP out
    input  wire        trk_snp_out_valid,
    output wire        trk_snp_out_ready,
    input  wire [ 1:0] trk_snp_out_opcode,
    input  wire [47:0] trk_snp_out_addr,
    input  wire [ 9:0] trk_snp_out_txnid,

    // RSP out sources
    input  wire       trk_rsp_out_valid,
    output wire       trk_rsp_out_ready,
    input  wire [1:0] trk_rsp_out_opcode,
    input  wire [9:0] trk_rsp_out_txnid,
    input  wire [9:0] trk_rsp_out_dbid,
    input  wire [1:0] trk_rsp_out_state,
    input  wire       trk_rsp_out_err,

    input  wire       se_rsp_out_valid,
    output wire       se_rsp_out_ready,
    input  wire [1:0] se_rsp_out_opcode,
    input  wire [9:0] se_rsp_out_txnid,
    input  wire [9:0] se_rsp_out_dbid,
    input  wire [1:0] se_rsp_out_state,
    input  wire       se_rsp_out_err,

    input  wire       prx_rsp_out_valid,
    output wire       prx_rsp_out_ready,
    input  wire [1:0] prx_rsp_out_opcode,
    input  wire [9:0] prx_rsp_out_txnid,
    input  wire [9:0] prx_rsp_out_dbid,
    input  wire [1:0] prx_rsp_out_state,
    input  wire       prx_rsp_out_err,

    // DAT out sources
    input  wire         trk_dat_out_valid,
    output wire         trk_dat_out_ready,
    input  wire [  1:0] trk_dat_out_opcode,
    input  wire [  9:0] trk_dat_out_txnid,
    input  wire [  9:0] trk_dat_out_dbid,
    input  wire [  1:0] trk_dat_out_state,
    input  wire         trk_dat_out_dirty,
    input  wire         trk_dat_out_err,
    input  wire [511:0] trk_dat_out_data,

    input  wire         se_dat_out_valid,
    output wire         se_dat_out_ready,
    input  wire [  1:0] se_dat_out_opcode,
    input  wire [  9:0] se_dat_out_txnid,
    input  wire [  9:0] se_dat_out_dbid,
    input  wire [  1:0] se_dat_out_state,
    input  wire         se_dat_out_dirty,
    input  wire         se_dat_out_err,
    input  wire [511:0] se_dat_out_data,

    input  wire         prx_dat_out_valid,
    output wire         prx_dat_out_ready,
    input  wire [  1:0] prx_dat_out_opcode,
    input  wire [  9:0] prx_dat_out_txnid,
    input  wire [  9:0] prx_dat_out_dbid,
    input  wire [  1:0] prx_dat_out_state,
    input  wire         prx_dat_out_dirty,
    input  wire         prx_dat_out_err,
    input  wire [511:0] prx_dat_out_data,

    // Error reports
    output reg        fab_err_valid,
    output reg [ 3:0] fab_err_kind,
    output reg [47:0] fab_err_addr,
    output reg [ 9:0] fab_err_id
);

  // Shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "mcb_defs.vh"
  `include "mcb_csr_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ADDR_W = MCB_ADDR_W;
  localparam integer LINE_ADDR_W = MCB_LINE_ADDR_W;
  localparam integer OFFSET_W = MCB_LINE_OFFSET_W;
  localparam integer TXNID_W = MCB_TXNID_W;
  localparam integer STATE_W = MCB_STATE_W;
  localparam integer LINE_W = MCB_LINE_W;
  localparam integer REQ_OP_W = MCB_DREQ_OP_W;
  localparam integer SNP_OP_W = MCB_DSNP_OP_W;
  localparam integer RSP_OP_W = MCB_DRSP_OP_W;
  localparam integer DAT_OP_W = MCB_DDAT_OP_W;

  localparam integer REQ_IN_W = REQ_OP_W + LINE_ADDR_W + TXNID_W;
  localparam integer SNP_IN_W = SNP_OP_W + LINE_ADDR_W + TXNID_W;
  localparam integer REQ_OUT_W = REQ_OP_W + ADDR_W + TXNID_W;
  localparam integer SNP_OUT_W = SNP_OP_W + ADDR_W + TXNID_W;
  localparam integer RSP_W = RSP_OP_W + 2 * TXNID_W + STATE_W + 1;
  localparam integer DAT_W = DAT_OP_W + 2 * TXNID_W + STATE_W + 2 + LINE_W;
  localparam integer OUT_SOURCES = 4;

  // Dbid of an error completion, outside every tracker index

  // Opcode 3 is not used on the die RSP, DAT and SNP channels
  localparam [1:0] UNUSED_OP = 2'd3;

  // Stage 1 channel heads
  wire                   req_valid_s1;
  wire                   req_ready_s1;
  wire [   REQ_IN_W-1:0] req_data_s1;
  wire [   REQ_OP_W-1:0] req_opcode_s1;
  wire [LINE_ADDR_W-1:0] req_line_s1;
  wire [    TXNID_W-1:0] req_txnid_s1;

  wire                   snp_valid_s1;
  wire                   snp_ready_s1;
  wire [   SNP_IN_W-1:0] snp_data_s1;
  wire [   SNP_OP_W-1:0] snp_opcode_s1;
  wire [LINE_ADDR_W-1:0] snp_line_s1;
  wire [    TXNID_W-1:0] snp_txnid_s1;

  wire                   rsp_valid_s1;
  wire                   rsp_ready_s1;
  wire [      RSP_W-1:0] rsp_data_s1;
  wire [   RSP_OP_W-1:0] rsp_opcode_s1;
  wire [    TXNID_W-1:0] rsp_txnid_s1;
  wire [    TXNID_W-1:0] rsp_dbid_s1;
  wire [    STATE_W-1:0] rsp_state_s1;
  wire                   rsp_err_s1;

  wire                   dat_valid_s1;
  wire                   dat_ready_s1;
  wire [      DAT_W-1:0] dat_data_s1;
  wire [   DAT_OP_W-1:0] dat_opcode_s1;
  wire [    TXNID_W-1:0] dat_txnid_s1;
  wire [    TXNID_W-1:0] dat_dbid_s1;
  wire [    STATE_W-1:0] dat_state_s1;
  wire                   dat_dirty_s1;
  wire                   dat_err_s1;
  wire [     LINE_W-1:0] dat_line_s1;

  // Input skid registers
  mcb_skid #(
      .WIDTH(REQ_IN_W)
  ) u_req_in_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (die_req_in_valid),
      .in_ready (die_req_in_ready),
      .in_data  ({die_req_in_opcode, die_req_in_addr[ADDR_W-1:OFFSET_W], die_req_in_txnid}),
      .out_valid(req_valid_s1),
      .out_ready(req_ready_s1),
      .out_data (req_data_s1)
  );

  mcb_skid #(
      .WIDTH(SNP_IN_W)
  ) u_snp_in_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (die_snp_in_valid),
      .in_ready (die_snp_in_ready),
      .in_data  ({die_snp_in_opcode, die_snp_in_addr[ADDR_W-1:OFFSET_W], die_snp_in_txnid}),
      .out_valid(snp_valid_s1),
      .out_ready(snp_ready_s1),
      .out_data (snp_data_s1)
  );

  mcb_skid #(
      .WIDTH(RSP_W)
  ) u_rsp_in_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(die_rsp_in_valid),
      .in_ready(die_rsp_in_ready),
      .in_data({
        die_rsp_in_opcode, die_rsp_in_txnid, die_rsp_in_dbid, die_rsp_in_state, die_rsp_in_err
      }),
      .out_valid(rsp_valid_s1),
      .out_ready(rsp_ready_s1),
      .out_data(rsp_data_s1)
  );

  mcb_skid #(
      .WIDTH(DAT_W)
  ) u_dat_in_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(die_dat_in_valid),
      .in_ready(die_dat_in_ready),
      .in_data({
        die_dat_in_opcode,
        die_dat_in_txnid,
        die_dat_in_dbid,
        die_dat_in_state,
        die_dat_in_dirty,
        die_dat_in_err,
        die_dat_in_data
      }),
      .out_valid(dat_valid_s1),
      .out_ready(dat_ready_s1),
      .out_data(dat_data_s1)
  );

  assign {req_opcode_s1, req_line_s1, req_txnid_s1} = req_data_s1;
  assign {snp_opcode_s1, snp_line_s1, snp_txnid_s1} = snp_data_s1;
  assign {rsp_opcode_s1, rsp_txnid_s1, rsp_dbid_s1, rsp_state_s1, rsp_err_s1} = rsp_data_s1;
  assign {dat_opcode_s1, dat_txnid_s1, dat_dbid_s1, dat_state_s1, dat_dirty_s1, dat_err_s1, dat_line_s1} = dat_data_s1;

  // Range decode
  wire        dec_remote_s1;
  wire        dec_local_s1;
  wire [ 1:0] dec_link_s1;

  // The match vector, miss flag and home are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] dec_first_s1;
  wire        dec_miss_s1;
  wire [ 1:0] dec_home_s1;
  /* verilator lint_on UNUSEDSIGNAL */

  mcb_fabric_decode #(
      .NUM_LINKS(NUM_LINKS)
  ) u_decode (
      .dec_line_s1    (req_line_s1),
      .cfg_socket_id  (cfg_socket_id),
      .cfg_range_valid(cfg_range_valid),
      .cfg_range_base (cfg_range_base),
      .cfg_range_limit(cfg_range_limit),
      .cfg_range_home (cfg_range_home),
      .dec_first_s1   (dec_first_s1),
      .dec_remote_s1  (dec_remote_s1),
      .dec_local_s1   (dec_local_s1),
      .dec_miss_s1    (dec_miss_s1),
      .dec_home_s1    (dec_home_s1),
      .dec_link_s1    (dec_link_s1)
  );

  // Classify channel heads
  wire         req_op_ok_s1 = (req_opcode_s1 <= MCB_DREQ_EVICT);
  wire         req_to_trk_s1 = req_op_ok_s1 && dec_remote_s1;
  wire         req_to_err_s1 = req_op_ok_s1 && !dec_remote_s1;
  wire         req_bad_s1 = req_valid_s1 && !req_op_ok_s1;
  wire         snp_bad_s1 = snp_valid_s1 && (snp_opcode_s1 == UNUSED_OP);
  wire         rsp_bad_s1 = rsp_valid_s1 && (rsp_opcode_s1 == UNUSED_OP);
  wire         dat_bad_s1 = dat_valid_s1 && (dat_opcode_s1 == UNUSED_OP);

  // Arbitrate the error report
  wire         report_rsp_s1 = rsp_bad_s1;
  wire         report_dat_s1 = dat_bad_s1 && !rsp_bad_s1;
  wire         report_snp_s1 = snp_bad_s1 && !rsp_bad_s1 && !dat_bad_s1;
  wire         report_free_req_s1 = !rsp_bad_s1 && !dat_bad_s1 && !snp_bad_s1;

  // Decode-error completion
  wire         err_req_ready_s1;
  wire         wd_valid_s1 = dat_valid_s1 && (dat_opcode_s1 == MCB_DDAT_WRITE_DATA);
  wire         wd_claim_s1;
  wire         wd_ready_s1;
  wire         rel_valid;
  wire         rel_ready;
  wire [  9:0] rel_txnid;
  wire [  9:0] rel_dbid;
  wire [  1:0] rel_state;
  wire         rel_dirty;
  wire         rel_err;
  wire [511:0] rel_data;
  wire         cmp_rsp_valid;
  wire         cmp_rsp_ready;
  wire [  9:0] cmp_rsp_txnid;
  wire         cmp_dat_valid;
  wire         cmp_dat_ready;
  wire [  9:0] cmp_dat_txnid;
  wire         req_fire_s1 = req_valid_s1 && req_ready_s1;
  wire         err_req_valid_s1 = req_valid_s1 && req_to_err_s1 && report_free_req_s1;

  mcb_fabric_error u_error (
      .clk                (clk),
      .rst_n              (rst_n),
      .die_req_push       (die_req_in_valid && die_req_in_ready),
      .die_req_push_opcode(die_req_in_opcode),
      .die_req_push_txnid (die_req_in_txnid),
      .req_pop_s1         (req_fire_s1),
      .req_pop_remote_s1  (req_fire_s1 && req_to_trk_s1 && (req_opcode_s1 == MCB_DREQ_WRITE_BACK)),
      .req_opcode_s1      (req_opcode_s1),
      .req_txnid_s1       (req_txnid_s1),
      .err_req_valid_s1   (err_req_valid_s1),
      .err_req_ready_s1   (err_req_ready_s1),
      .wd_valid_s1        (wd_valid_s1),
      .wd_claim_s1        (wd_claim_s1),
      .wd_ready_s1        (wd_ready_s1),
      .wd_txnid_s1        (dat_txnid_s1),
      .wd_dbid_s1         (dat_dbid_s1),
      .wd_state_s1        (dat_state_s1),
      .wd_dirty_s1        (dat_dirty_s1),
      .wd_err_s1          (dat_err_s1),
      .wd_data_s1         (dat_line_s1),
      .rel_valid          (rel_valid),
      .rel_ready          (rel_ready),
      .rel_txnid          (rel_txnid),
      .rel_dbid           (rel_dbid),
      .rel_state          (rel_state),
      .rel_dirty          (rel_dirty),
      .rel_err            (rel_err),
      .rel_data           (rel_data),
      .cmp_rsp_valid      (cmp_rsp_valid),
      .cmp_rsp_ready      (cmp_rsp_ready),
      .cmp_rsp_txnid      (cmp_rsp_txnid),
      .cmp_dat_valid      (cmp_dat_valid),
      .cmp_dat_ready      (cmp_dat_ready),
      .cmp_dat_txnid      (cmp_dat_txnid)
  );

  // Route REQ
  assign trk_req_valid = req_valid_s1 && req_to_trk_s1;
  assign trk_req_opcode = req_opcode_s1;
  assign trk_req_addr = {req_line_s1, {OFFSET_W{1'b0}}};
  assign trk_req_txnid = req_txnid_s1;
  assign trk_req_link = dec_link_s1;
  assign req_ready_s1 = req_to_trk_s1 ? trk_req_ready :
      req_to_err_s1 ? (err_req_ready_s1 && report_free_req_s1) : report_free_req_s1;

  // Route SNP
  assign se_snp_in_valid = snp_valid_s1 && !snp_bad_s1;
  assign se_snp_in_opcode = snp_opcode_s1;
  assign se_snp_in_addr = {snp_line_s1, {OFFSET_W{1'b0}}};
  assign se_snp_in_txnid = snp_txnid_s1;
  assign snp_ready_s1 = snp_bad_s1 ? report_snp_s1 : se_snp_in_ready;

  // Route RSP by opcode
  wire rsp_to_prx_s1 = (rsp_opcode_s1 == MCB_DRSP_COMP);
  wire rsp_drop_ack_s1 = (rsp_opcode_s1 == MCB_DRSP_COMP_ACK) && (rsp_txnid_s1 == MCB_ERR_DBID);
  wire rsp_to_trk_s1 = (rsp_opcode_s1 == MCB_DRSP_SNP_RESP) ||
      ((rsp_opcode_s1 == MCB_DRSP_COMP_ACK) && !rsp_drop_ack_s1);

  assign prx_rsp_in_valid = rsp_valid_s1 && rsp_to_prx_s1;
  assign trk_rsp_in_valid = rsp_valid_s1 && rsp_to_trk_s1;
  assign rsp_ready_s1 = rsp_to_prx_s1 ? prx_rsp_in_ready : rsp_to_trk_s1 ? trk_rsp_in_ready : 1'b1;

  assign prx_rsp_in_opcode = rsp_opcode_s1;
  assign prx_rsp_in_txnid = rsp_txnid_s1;
  assign prx_rsp_in_dbid = rsp_dbid_s1;
  assign prx_rsp_in_state = rsp_state_s1;
  assign prx_rsp_in_err = rsp_err_s1;
  assign trk_rsp_in_opcode = rsp_opcode_s1;
  assign trk_rsp_in_txnid = rsp_txnid_s1;
  assign trk_rsp_in_dbid = rsp_dbid_s1;
  assign trk_rsp_in_state = rsp_state_s1;
  assign trk_rsp_in_err = rsp_err_s1;

  // Route DAT by opcode
  wire dat_to_prx_s1 = (dat_opcode_s1 == MCB_DDAT_COMP_DATA);
  wire dat_to_err_s1 = (dat_opcode_s1 == MCB_DDAT_WRITE_DATA) && wd_claim_s1;
  wire dat_to_trk_s1 = (dat_opcode_s1 == MCB_DDAT_SNP_RESP_DATA) ||
      ((dat_opcode_s1 == MCB_DDAT_WRITE_DATA) && !wd_claim_s1);

  // Held WriteData goes to the tracker ahead of the channel head because it is older.
  assign rel_ready = trk_dat_in_ready;
  assign trk_dat_in_valid = rel_valid || (dat_valid_s1 && dat_to_trk_s1);
  assign trk_dat_in_opcode = rel_valid ? MCB_DDAT_WRITE_DATA : dat_opcode_s1;
  assign trk_dat_in_txnid = rel_valid ? rel_txnid : dat_txnid_s1;
  assign trk_dat_in_dbid = rel_valid ? rel_dbid : dat_dbid_s1;
  assign trk_dat_in_state = rel_valid ? rel_state : dat_state_s1;
  assign trk_dat_in_dirty = rel_valid ? rel_dirty : dat_dirty_s1;
  assign trk_dat_in_err = rel_valid ? rel_err : dat_err_s1;
  assign trk_dat_in_data = rel_valid ? rel_data : dat_line_s1;

  assign prx_dat_in_valid = dat_valid_s1 && dat_to_prx_s1;
  assign prx_dat_in_opcode = dat_opcode_s1;
  assign prx_dat_in_txnid = dat_txnid_s1;
  assign prx_dat_in_dbid = dat_dbid_s1;
  assign prx_dat_in_state = dat_state_s1;
  assign prx_dat_in_dirty = dat_dirty_s1;
  assign prx_dat_in_err = dat_err_s1;
  assign prx_dat_in_data = dat_line_s1;

  assign dat_ready_s1 = dat_to_prx_s1 ? prx_dat_in_ready :
      dat_to_err_s1 ? wd_ready_s1 :
      dat_to_trk_s1 ? (trk_dat_in_ready && !rel_valid) : report_dat_s1;

  // Register the error report
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fab_err_valid <= 1'b0;
      fab_err_kind <= MCB_ERR_NONE;
      fab_err_addr <= {ADDR_W{1'b0}};
      fab_err_id <= {TXNID_W{1'b0}};
    end else begin
      fab_err_valid <= 1'b0;
      if (report_rsp_s1) begin
        fab_err_valid <= 1'b1;
        fab_err_kind <= MCB_ERR_PROTOCOL;
        fab_err_addr <= {ADDR_W{1'b0}};
        fab_err_id <= rsp_txnid_s1;
      end else if (report_dat_s1) begin
        fab_err_valid <= 1'b1;
        fab_err_kind <= MCB_ERR_PROTOCOL;
        fab_err_addr <= {ADDR_W{1'b0}};
        fab_err_id <= dat_txnid_s1;
      end else if (report_snp_s1) begin
        fab_err_valid <= 1'b1;
        fab_err_kind <= MCB_ERR_PROTOCOL;
        fab_err_addr <= {snp_line_s1, {OFFSET_W{1'b0}}};
        fab_err_id <= snp_txnid_s1;
      end else if (req_fire_s1 && !req_to_trk_s1) begin
        fab_err_valid <= 1'b1;
        fab_err_kind <= req_bad_s1 ? MCB_ERR_PROTOCOL :
            dec_local_s1 ? MCB_ERR_DECODE_LOCAL : MCB_ERR_DECODE_MISS;
        fab_err_addr <= {req_line_s1, {OFFSET_W{1'b0}}};
        fab_err_id <= req_txnid_s1;
      end
    end
  end

  // Output skid registers
  mcb_skid #(
      .WIDTH(REQ_OUT_W)
  ) u_req_out_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (prx_req_out_valid),
      .in_ready (prx_req_out_ready),
      .in_data  ({prx_req_out_opcode, prx_req_out_addr, prx_req_out_txnid}),
      .out_valid(die_req_out_valid),
      .out_ready(die_req_out_ready),
      .out_data ({die_req_out_opcode, die_req_out_addr, die_req_out_txnid})
  );

  mcb_skid #(
      .WIDTH(SNP_OUT_W)
  ) u_snp_out_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (trk_snp_out_valid),
      .in_ready (trk_snp_out_ready),
      .in_data  ({trk_snp_out_opcode, trk_snp_out_addr, trk_snp_out_txnid}),
      .out_valid(die_snp_out_valid),
      .out_ready(die_snp_out_ready),
      .out_data ({die_snp_out_opcode, die_snp_out_addr, die_snp_out_txnid})
  );

  // Merge RSP sources
  wire [OUT_SOURCES-1:0] rsp_out_req;
  wire [OUT_SOURCES-1:0] rsp_out_grant;
  wire                   rsp_out_valid_s0;
  wire                   rsp_out_ready_s0;
  reg  [      RSP_W-1:0] rsp_out_data_s0;

  wire [OUT_SOURCES-1:0] rsp_out_pick;
  reg  [OUT_SOURCES-1:0] rsp_out_held_q;
  reg                    rsp_out_hold_q;

  assign rsp_out_req = {cmp_rsp_valid, prx_rsp_out_valid, se_rsp_out_valid, trk_rsp_out_valid};
  assign rsp_out_valid_s0 = |rsp_out_req;

  mcb_rr_arb #(
      .N(OUT_SOURCES)
  ) u_rsp_out_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (rsp_out_req),
      .advance(rsp_out_valid_s0 && rsp_out_ready_s0),
      .grant  (rsp_out_pick)
  );

  // Hold the grant while the skid is full, so the merged stream stays stable. The held source
  // keeps its valid until it is taken, so the held grant still names a requester.
  assign rsp_out_grant = rsp_out_hold_q ? rsp_out_held_q : rsp_out_pick;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_out_hold_q <= 1'b0;
      rsp_out_held_q <= {OUT_SOURCES{1'b0}};
    end else begin
      rsp_out_hold_q <= rsp_out_valid_s0 && !rsp_out_ready_s0;
      rsp_out_held_q <= rsp_out_grant;
    end
  end

  always @* begin
    case (1'b1)
      rsp_out_grant[0]:
      rsp_out_data_s0 = {
        trk_rsp_out_opcode, trk_rsp_out_txnid, trk_rsp_out_dbid, trk_rsp_out_state, trk_rsp_out_err
      };
      rsp_out_grant[1]:
      rsp_out_data_s0 = {
        se_rsp_out_opcode, se_rsp_out_txnid, se_rsp_out_dbid, se_rsp_out_state, se_rsp_out_err
      };
      rsp_out_grant[2]:
      rsp_out_data_s0 = {
        prx_rsp_out_opcode, prx_rsp_out_txnid, prx_rsp_out_dbid, prx_rsp_out_state, prx_rsp_out_err
      };
      default: rsp_out_data_s0 = {MCB_DRSP_COMP, cmp_rsp_txnid, MCB_ERR_DBID, MCB_STATE_I, 1'b1};
    endcase
  end

  assign trk_rsp_out_ready = rsp_out_grant[0] && rsp_out_ready_s0;
  assign se_rsp_out_ready = rsp_out_grant[1] && rsp_out_ready_s0;
  assign prx_rsp_out_ready = rsp_out_grant[2] && rsp_out_ready_s0;
  assign cmp_rsp_ready = rsp_out_grant[3] && rsp_out_ready_s0;

  mcb_skid #(
      .WIDTH(RSP_W)
  ) u_rsp_out_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rsp_out_valid_s0),
      .in_ready(rsp_out_ready_s0),
      .in_data(rsp_out_data_s0),
      .out_valid(die_rsp_out_valid),
      .out_ready(die_rsp_out_ready),
      .out_data({
        die_rsp_out_opcode, die_rsp_out_txnid, die_rsp_out_dbid, die_rsp_out_state, die_rsp_out_err
      })
  );

  // Merge DAT sources
  wire [OUT_SOURCES-1:0] dat_out_req;
  wire [OUT_SOURCES-1:0] dat_out_grant;
  wire dat_out_valid_s0;
  wire dat_out_ready_s0;
  reg [DAT_W-1:0] dat_out_data_s0;

  wire [OUT_SOURCES-1:0] dat_out_pick;
  reg [OUT_SOURCES-1:0] dat_out_held_q;
  reg dat_out_hold_q;

  // Count CA-B WriteBacks still in the request skid. Their WriteData waits until every one has
  // crossed die_req_out, because the die must see the WriteBack before its data.
  reg [1:0] wb_in_skid_q;
  wire                   wb_skid_push = prx_req_out_valid && prx_req_out_ready &&
      (prx_req_out_opcode == MCB_DREQ_WRITE_BACK);
  wire                   wb_skid_pop = die_req_out_valid && die_req_out_ready &&
      (die_req_out_opcode == MCB_DREQ_WRITE_BACK);
  wire prx_write_data = prx_dat_out_opcode == MCB_DDAT_WRITE_DATA;
  wire prx_dat_allowed = !prx_write_data || (wb_in_skid_q == 2'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_in_skid_q <= 2'd0;
    end else begin
      wb_in_skid_q <= wb_in_skid_q + {1'b0, wb_skid_push} - {1'b0, wb_skid_pop};
    end
  end

  assign dat_out_req = {
    cmp_dat_valid, prx_dat_out_valid && prx_dat_allowed, se_dat_out_valid, trk_dat_out_valid
  };
  assign dat_out_valid_s0 = |dat_out_req;

  mcb_rr_arb #(
      .N(OUT_SOURCES)
  ) u_dat_out_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (dat_out_req),
      .advance(dat_out_valid_s0 && dat_out_ready_s0),
      .grant  (dat_out_pick)
  );

  // Hold the grant while the skid is full, as for RSP
  assign dat_out_grant = dat_out_hold_q ? dat_out_held_q : dat_out_pick;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dat_out_hold_q <= 1'b0;
      dat_out_held_q <= {OUT_SOURCES{1'b0}};
    end else begin
      dat_out_hold_q <= dat_out_valid_s0 && !dat_out_ready_s0;
      dat_out_held_q <= dat_out_grant;
    end
  end

  always @* begin
    case (1'b1)
      dat_out_grant[0]:
      dat_out_data_s0 = {
        trk_dat_out_opcode,
        trk_dat_out_txnid,
        trk_dat_out_dbid,
        trk_dat_out_state,
        trk_dat_out_dirty,
        trk_dat_out_err,
        trk_dat_out_data
      };
      dat_out_grant[1]:
      dat_out_data_s0 = {
        se_dat_out_opcode,
        se_dat_out_txnid,
        se_dat_out_dbid,
        se_dat_out_state,
        se_dat_out_dirty,
        se_dat_out_err,
        se_dat_out_data
      };
      dat_out_grant[2]:
      dat_out_data_s0 = {
        prx_dat_out_opcode,
        prx_dat_out_txnid,
        prx_dat_out_dbid,
        prx_dat_out_state,
        prx_dat_out_dirty,
        prx_dat_out_err,
        prx_dat_out_data
      };
      default:
      dat_out_data_s0 = {
        MCB_DDAT_COMP_DATA, cmp_dat_txnid, MCB_ERR_DBID, MCB_STATE_I, 1'b0, 1'b1, {LINE_W{1'b0}}
      };
    endcase
  end

  assign trk_dat_out_ready = dat_out_grant[0] && dat_out_ready_s0;
  assign se_dat_out_ready = dat_out_grant[1] && dat_out_ready_s0;
  assign prx_dat_out_ready = dat_out_grant[2] && dat_out_ready_s0;
  assign cmp_dat_ready = dat_out_grant[3] && dat_out_ready_s0;

  mcb_skid #(
      .WIDTH(DAT_W)
  ) u_dat_out_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(dat_out_valid_s0),
      .in_ready(dat_out_ready_s0),
      .in_data(dat_out_data_s0),
      .out_valid(die_dat_out_valid),
      .out_ready(die_dat_out_ready),
      .out_data({
        die_dat_out_opcode,
        die_dat_out_txnid,
        die_dat_out_dbid,
        die_dat_out_state,
        die_dat_out_dirty,
        die_dat_out_err,
        die_dat_out_data
      })
  );

endmodule
