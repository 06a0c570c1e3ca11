// Fabric port die inputs

module mcb_fabric_die_in #(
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

    // Configuration
    input wire [      1:0] cfg_socket_id,
    input wire [     15:0] cfg_range_valid,
    input wire [16*42-1:0] cfg_range_base,
    input wire [16*42-1:0] cfg_range_limit,
    input wire [ 16*2-1:0] cfg_range_home,

    // Tracker requests
    output wire         trk_req_valid,
    input  wire         trk_req_ready,
    output wire [  2:0] trk_req_opcode,
    output wire [ 47:0] trk_req_addr,
    output wire [  9:0] trk_req_txnid,
    output wire [  1:0] trk_req_link,
    output wire [ 47:0] trk_req_next_addr,
    output wire         trk_req_next_wb,
    output wire         trk_req_given,

    // Line of a die SnpRespData that the tracker has just taken
    input wire                 trk_give_valid,
    // Line offset bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [         47:0] trk_give_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [NUM_LINKS-1:0] trk_req_link_full,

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
    input  wire        se_snp_hold,
    output wire [ 1:0] se_snp_in_opcode,
    output wire [47:0] se_snp_in_addr,
    output wire [ 9:0] se_snp_in_txnid,

    // Decode-error completions to the die outputs
    output wire       cmp_rsp_valid,
    input  wire       cmp_rsp_ready,
    output wire [9:0] cmp_rsp_txnid,
    output wire       cmp_dat_valid,
    input  wire       cmp_dat_ready,
    output wire [9:0] cmp_dat_txnid,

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
  localparam integer RSP_W = RSP_OP_W + 2 * TXNID_W + STATE_W + 1;
  localparam integer DAT_W = DAT_OP_W + 2 * TXNID_W + STATE_W + 2 + LINE_W;

  // Opcode 3 is not used on the die RSP, DAT and SNP channels
  localparam [1:0] UNUSED_OP = 2'd3;

  // Stage 1 channel heads
  wire                   req_valid_s1;
  wire                   req_ready_s1;
  wire [   REQ_IN_W-1:0] req_data_s1;
  wire [   REQ_OP_W-1:0] req_opcode_s1;
  wire [LINE_ADDR_W-1:0] req_line_s1;
  wire [    TXNID_W-1:0] req_txnid_s1;
  // Only the line of the next REQ head is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   REQ_IN_W-1:0] req_data_s0;
  /* verilator lint_on UNUSEDSIGNAL */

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
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (die_req_in_valid),
      .in_hold      (1'b0),
      .in_ready     (die_req_in_ready),
      .in_data      ({die_req_in_opcode, die_req_in_addr[ADDR_W-1:OFFSET_W], die_req_in_txnid}),
      .out_valid    (req_valid_s1),
      .out_ready    (req_ready_s1),
      .out_data     (req_data_s1),
      .out_next_data(req_data_s0)
  );

  // Take no die snoop while the snoop engine skips a lookup, because a snoop taken in that cycle
  // would wait a cycle in the skid and miss its 4-cycle answer
  /* verilator lint_off PINCONNECTEMPTY */
  mcb_skid #(
      .WIDTH(SNP_IN_W)
  ) u_snp_in_skid (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (die_snp_in_valid),
      .in_hold      (se_snp_hold),
      .in_ready     (die_snp_in_ready),
      .in_data      ({die_snp_in_opcode, die_snp_in_addr[ADDR_W-1:OFFSET_W], die_snp_in_txnid}),
      .out_valid    (snp_valid_s1),
      .out_ready    (snp_ready_s1),
      .out_data     (snp_data_s1),
      .out_next_data()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  /* verilator lint_off PINCONNECTEMPTY */
  mcb_skid #(
      .WIDTH(RSP_W)
  ) u_rsp_in_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(die_rsp_in_valid),
      .in_hold(1'b0),
      .in_ready(die_rsp_in_ready),
      .in_data({
        die_rsp_in_opcode, die_rsp_in_txnid, die_rsp_in_dbid, die_rsp_in_state, die_rsp_in_err
      }),
      .out_valid(rsp_valid_s1),
      .out_ready(rsp_ready_s1),
      .out_data(rsp_data_s1),
      .out_next_data()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  /* verilator lint_off PINCONNECTEMPTY */
  mcb_skid #(
      .WIDTH(DAT_W)
  ) u_dat_in_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(die_dat_in_valid),
      .in_hold(1'b0),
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
      .out_data(dat_data_s1),
      .out_next_data()
  );
  /* verilator lint_on PINCONNECTEMPTY */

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
  wire       req_op_ok_s1 = (req_opcode_s1 <= MCB_DREQ_EVICT);
  wire       req_to_trk_s1 = req_op_ok_s1 && dec_remote_s1;
  wire       req_to_err_s1 = req_op_ok_s1 && !dec_remote_s1;
  wire       req_bad_s1 = req_valid_s1 && !req_op_ok_s1;
  wire       snp_bad_s1 = snp_valid_s1 && (snp_opcode_s1 == UNUSED_OP);
  wire       rsp_bad_s1 = rsp_valid_s1 && (rsp_opcode_s1 == UNUSED_OP);
  wire       dat_bad_s1 = dat_valid_s1 && (dat_opcode_s1 == UNUSED_OP);

  // Pick the error report in rotation among the heads that need one
  wire [3:0] report_want_s1 = {req_valid_s1 && !req_to_trk_s1, snp_bad_s1, dat_bad_s1, rsp_bad_s1};
  wire [3:0] report_grant_s1;

  mcb_rr_arb #(
      .N(4)
  ) u_report_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (report_want_s1),
      .advance(1'b1),
      .grant  (report_grant_s1)
  );

  wire report_rsp_s1 = report_grant_s1[0];
  wire report_dat_s1 = report_grant_s1[1];
  wire report_snp_s1 = report_grant_s1[2];
  wire report_free_req_s1 = report_grant_s1[3];

  // Mark given WriteBacks inside the REQ skid only. One still offered on die_req_in has not sent
  // its WriteData, so the die marks that beat instead.
  wire [LINE_ADDR_W-1:0] give_line = trk_give_addr[ADDR_W-1:OFFSET_W];
  wire req_push = die_req_in_valid && die_req_in_ready;

  // Keep a DAT head offered to the tracker routed there until taken, even if a later WriteBack
  // with its txnid enters the REQ skid and would claim it
  wire head_trk_valid_s1;
  wire head_trk_ready_s1;
  reg head_trk_hold_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_trk_hold_q <= 1'b0;
    end else begin
      head_trk_hold_q <= head_trk_valid_s1 && !head_trk_ready_s1;
    end
  end

  // Decode-error completion
  wire         err_req_ready_s1;
  wire         wd_valid_s1;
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
  wire         req_fire_s1 = req_valid_s1 && req_ready_s1;
  wire         err_req_valid_s1 = req_valid_s1 && req_to_err_s1 && report_free_req_s1;

  assign wd_valid_s1 = dat_valid_s1 && (dat_opcode_s1 == MCB_DDAT_WRITE_DATA) && !head_trk_hold_q;

  mcb_fabric_error u_error (
      .clk                (clk),
      .rst_n              (rst_n),
      .die_req_push       (req_push),
      .die_req_push_opcode(die_req_in_opcode),
      .die_req_push_txnid (die_req_in_txnid),
      .die_req_push_line  (die_req_in_addr[ADDR_W-1:OFFSET_W]),
      .req_pop_s1         (req_fire_s1),
      .req_pop_remote_s1  (req_fire_s1 && req_to_trk_s1 && (req_opcode_s1 == MCB_DREQ_WRITE_BACK)),
      .req_opcode_s1      (req_opcode_s1),
      .req_txnid_s1       (req_txnid_s1),
      .give_valid         (trk_give_valid),
      .give_line          (give_line),
      .req_given_s1       (trk_req_given),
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

  // Route REQ. A request for a link whose share of tracker entries is used up waits here.
  reg req_link_full_s1;

  always @* begin : link_full_select
    integer l;
    req_link_full_s1 = 1'b0;
    for (l = 0; l < NUM_LINKS; l = l + 1) begin
      req_link_full_s1 = req_link_full_s1 || (trk_req_link_full[l] && (dec_link_s1 == l[1:0]));
    end
  end

  assign trk_req_valid = req_valid_s1 && req_to_trk_s1 && !req_link_full_s1;
  assign trk_req_opcode = req_opcode_s1;
  assign trk_req_addr = {req_line_s1, {OFFSET_W{1'b0}}};

  // Line of the next REQ head, for the tracker's registered same-line check
  assign trk_req_next_addr = {req_data_s0[TXNID_W+:LINE_ADDR_W], {OFFSET_W{1'b0}}};
  assign trk_req_next_wb = (req_data_s0[TXNID_W+LINE_ADDR_W+:REQ_OP_W] == MCB_DREQ_WRITE_BACK);
  assign trk_req_txnid = req_txnid_s1;
  assign trk_req_link = dec_link_s1;
  assign req_ready_s1 = req_to_trk_s1 ? (trk_req_ready && !req_link_full_s1) :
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
  assign rsp_ready_s1 = rsp_to_prx_s1 ? prx_rsp_in_ready : rsp_to_trk_s1 ? trk_rsp_in_ready :
      !rsp_bad_s1 || report_rsp_s1;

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
  wire dat_to_err_s1 = (dat_opcode_s1 == MCB_DDAT_WRITE_DATA) && wd_claim_s1 && !head_trk_hold_q;
  wire dat_to_trk_s1 = head_trk_hold_q || (dat_opcode_s1 == MCB_DDAT_SNP_RESP_DATA) ||
      ((dat_opcode_s1 == MCB_DDAT_WRITE_DATA) && !wd_claim_s1);

  assign head_trk_valid_s1 = dat_valid_s1 && dat_to_trk_s1;

  // Offer released WriteData ahead of the channel head, because it is older, unless the head
  // was offered and refused in the last cycle. The choice comes from flops alone, which keeps
  // the head's claim compare off the select of the 538-bit payload into the tracker.
  reg  head_shown_q;
  wire trk_dat_rel_s1 = rel_valid && !head_shown_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_shown_q <= 1'b0;
    end else begin
      head_shown_q <= head_trk_valid_s1 && !trk_dat_rel_s1 && !trk_dat_in_ready;
    end
  end

  assign rel_ready = trk_dat_in_ready && trk_dat_rel_s1;
  assign head_trk_ready_s1 = trk_dat_in_ready && !trk_dat_rel_s1;
  assign trk_dat_in_valid = trk_dat_rel_s1 || head_trk_valid_s1;
  assign trk_dat_in_opcode = trk_dat_rel_s1 ? MCB_DDAT_WRITE_DATA : dat_opcode_s1;
  assign trk_dat_in_txnid = trk_dat_rel_s1 ? rel_txnid : dat_txnid_s1;
  assign trk_dat_in_dbid = trk_dat_rel_s1 ? rel_dbid : dat_dbid_s1;
  assign trk_dat_in_state = trk_dat_rel_s1 ? rel_state : dat_state_s1;
  assign trk_dat_in_dirty = trk_dat_rel_s1 ? rel_dirty : dat_dirty_s1;
  assign trk_dat_in_err = trk_dat_rel_s1 ? rel_err : dat_err_s1;
  assign trk_dat_in_data = trk_dat_rel_s1 ? rel_data : dat_line_s1;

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
      dat_to_trk_s1 ? head_trk_ready_s1 : report_dat_s1;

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

endmodule
