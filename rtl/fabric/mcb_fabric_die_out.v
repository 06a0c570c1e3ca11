// Fabric port die outputs

module mcb_fabric_die_out (
    input wire clk,
    input wire rst_n,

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

    input  wire       se_miss_valid,
    input  wire [9:0] se_miss_txnid,
    output wire       fab_miss_room,
    output reg        fab_rsp_pause,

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
    input  wire [6:0] prx_rsp_out_entry,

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

    // Decode-error completions
    input  wire       cmp_rsp_valid,
    output wire       cmp_rsp_ready,
    input  wire [9:0] cmp_rsp_txnid,
    input  wire       cmp_dat_valid,
    output wire       cmp_dat_ready,
    input  wire [9:0] cmp_dat_txnid,

    // Proxy messages transferred to the die
    output reg       fab_ack_sent_valid,
    output reg [6:0] fab_ack_sent_entry,
    output reg       fab_wd_sent_valid,
    output reg [6:0] fab_wd_sent_entry
);

  // Shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "mcb_defs.vh"
  `include "mcb_csr_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ADDR_W = MCB_ADDR_W;
  localparam integer TXNID_W = MCB_TXNID_W;
  localparam integer STATE_W = MCB_STATE_W;
  localparam integer LINE_W = MCB_LINE_W;
  localparam integer REQ_OP_W = MCB_DREQ_OP_W;
  localparam integer SNP_OP_W = MCB_DSNP_OP_W;
  localparam integer RSP_OP_W = MCB_DRSP_OP_W;
  localparam integer DAT_OP_W = MCB_DDAT_OP_W;

  localparam integer REQ_OUT_W = REQ_OP_W + ADDR_W + TXNID_W;
  localparam integer SNP_OUT_W = SNP_OP_W + ADDR_W + TXNID_W;
  localparam integer RSP_W = RSP_OP_W + 2 * TXNID_W + STATE_W + 1;
  localparam integer ENTRY_W = 7;
  localparam integer RSP_TAG_W = RSP_W + ENTRY_W;
  localparam integer DAT_W = DAT_OP_W + 2 * TXNID_W + STATE_W + 2 + LINE_W;
  localparam integer OUT_SOURCES = 4;
  localparam integer SOURCE_W = 2;

  // Output skid registers
  /* verilator lint_off PINCONNECTEMPTY */
  mcb_skid #(
      .WIDTH(REQ_OUT_W)
  ) u_req_out_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (prx_req_out_valid),
      .in_hold  (1'b0),
      .in_ready (prx_req_out_ready),
      .in_data  ({prx_req_out_opcode, prx_req_out_addr, prx_req_out_txnid}),
      .out_valid(die_req_out_valid),
      .out_ready(die_req_out_ready),
      .out_data ({die_req_out_opcode, die_req_out_addr, die_req_out_txnid}),
      .out_next_data()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  /* verilator lint_off PINCONNECTEMPTY */
  mcb_skid #(
      .WIDTH(SNP_OUT_W)
  ) u_snp_out_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (trk_snp_out_valid),
      .in_hold  (1'b0),
      .in_ready (trk_snp_out_ready),
      .in_data  ({trk_snp_out_opcode, trk_snp_out_addr, trk_snp_out_txnid}),
      .out_valid(die_snp_out_valid),
      .out_ready(die_snp_out_ready),
      .out_data ({die_snp_out_opcode, die_snp_out_addr, die_snp_out_txnid}),
      .out_next_data()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Merge RSP sources: tracker, snoop engine, proxy, then error completions. Each message carries
  // the proxy entry of a CompAck, zero for the others, until it leaves on die_rsp_out.
  wire                   rsp_merge_valid;
  wire                   rsp_merge_ready;
  wire [  RSP_TAG_W-1:0] rsp_merge_data;
  wire [OUT_SOURCES-1:0] rsp_out_source_ready;

  /* verilator lint_off PINCONNECTEMPTY */
  // The source index is not needed once merged
  mcb_rr_merge #(
      .N    (OUT_SOURCES),
      .WIDTH(RSP_TAG_W),
      .SEL_W(SOURCE_W)
  ) u_rsp_out_merge (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid({cmp_rsp_valid, prx_rsp_out_valid, se_rsp_out_valid, trk_rsp_out_valid}),
      .in_ready(rsp_out_source_ready),
      .in_data({
        MCB_DRSP_COMP,
        cmp_rsp_txnid,
        MCB_ERR_DBID,
        MCB_STATE_I,
        1'b1,
        {ENTRY_W{1'b0}},
        prx_rsp_out_opcode,
        prx_rsp_out_txnid,
        prx_rsp_out_dbid,
        prx_rsp_out_state,
        prx_rsp_out_err,
        prx_rsp_out_entry,
        se_rsp_out_opcode,
        se_rsp_out_txnid,
        se_rsp_out_dbid,
        se_rsp_out_state,
        se_rsp_out_err,
        {ENTRY_W{1'b0}},
        trk_rsp_out_opcode,
        trk_rsp_out_txnid,
        trk_rsp_out_dbid,
        trk_rsp_out_state,
        trk_rsp_out_err,
        {ENTRY_W{1'b0}}
      }),
      .out_valid(rsp_merge_valid),
      .out_ready(rsp_merge_ready),
      .out_data(rsp_merge_data),
      .out_source()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign trk_rsp_out_ready = rsp_out_source_ready[0];
  assign se_rsp_out_ready  = rsp_out_source_ready[1];
  assign prx_rsp_out_ready = rsp_out_source_ready[2];
  assign cmp_rsp_ready     = rsp_out_source_ready[3];

  // Put filter-miss answers ahead of the merged stream. The snoop engine sends one only when the
  // skid has room, so it never waits and keeps its 4-cycle answer.
  wire rsp_out_valid_s0 = se_miss_valid || rsp_merge_valid;
  wire rsp_out_ready_s0;
  wire [RSP_TAG_W-1:0] rsp_out_data_s0 = se_miss_valid ?
      {MCB_DRSP_SNP_RESP, se_miss_txnid, {TXNID_W{1'b0}}, MCB_STATE_I, 1'b0, {ENTRY_W{1'b0}}} :
      rsp_merge_data;

  // Deny the miss path while a merged message waits at the skid. It was shown to the skid
  // without being taken, so it must stay at the skid input until the skid takes it.
  reg rsp_merge_wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_merge_wait_q <= 1'b0;
    end else begin
      rsp_merge_wait_q <= rsp_merge_valid && !rsp_out_ready_s0;
    end
  end

  assign fab_miss_room   = rsp_out_ready_s0 && !rsp_merge_wait_q;
  assign rsp_merge_ready = rsp_out_ready_s0 && !se_miss_valid;

  // Ask for a lookup-free cycle when a miss answer holds back the merged message and no earlier
  // ask is on its way. A pause reaches the snoop engine's answer stage three cycles after it is
  // raised, so the merged message waits at most four cycles behind miss answers.
  reg  [1:0] rsp_pause_age_q;
  wire       rsp_merge_blocked = rsp_merge_valid && se_miss_valid;
  wire       rsp_pause_flight = fab_rsp_pause || (rsp_pause_age_q != 2'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fab_rsp_pause   <= 1'b0;
      rsp_pause_age_q <= 2'd0;
    end else begin
      fab_rsp_pause   <= rsp_merge_blocked && !rsp_pause_flight;
      rsp_pause_age_q <= {rsp_pause_age_q[0], fab_rsp_pause};
    end
  end

  wire [ENTRY_W-1:0] rsp_out_entry;

  /* verilator lint_off PINCONNECTEMPTY */
  mcb_skid #(
      .WIDTH(RSP_TAG_W)
  ) u_rsp_out_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rsp_out_valid_s0),
      .in_hold(1'b0),
      .in_ready(rsp_out_ready_s0),
      .in_data(rsp_out_data_s0),
      .out_valid(die_rsp_out_valid),
      .out_ready(die_rsp_out_ready),
      .out_data({
        die_rsp_out_opcode,
        die_rsp_out_txnid,
        die_rsp_out_dbid,
        die_rsp_out_state,
        die_rsp_out_err,
        rsp_out_entry
      }),
      .out_next_data()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Count CA-B WriteBacks still in the request skid. Their WriteData waits until every one has
  // crossed die_req_out, because the die must see the WriteBack before its data.
  reg [1:0] wb_in_skid_q;
  wire       wb_skid_push = prx_req_out_valid && prx_req_out_ready &&
      (prx_req_out_opcode == MCB_DREQ_WRITE_BACK);
  wire       wb_skid_pop = die_req_out_valid && die_req_out_ready &&
      (die_req_out_opcode == MCB_DREQ_WRITE_BACK);
  wire prx_write_data = prx_dat_out_opcode == MCB_DDAT_WRITE_DATA;

  // Keep WriteData offered once it is shown to the merge. A later WriteBack entering the skid
  // belongs to another line, and withdrawing the offer would drop a raised valid.
  reg prx_dat_shown_q;
  wire prx_dat_allowed = !prx_write_data || (wb_in_skid_q == 2'd0) || prx_dat_shown_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_in_skid_q    <= 2'd0;
      prx_dat_shown_q <= 1'b0;
    end else begin
      wb_in_skid_q    <= wb_in_skid_q + {1'b0, wb_skid_push} - {1'b0, wb_skid_pop};
      prx_dat_shown_q <= prx_dat_out_valid && prx_dat_allowed && !prx_dat_out_ready;
    end
  end

  // Merge DAT sources in the same order as RSP
  wire                   dat_out_valid_s0;
  wire                   dat_out_ready_s0;
  wire [      DAT_W-1:0] dat_out_data_s0;
  wire [OUT_SOURCES-1:0] dat_out_source_ready;

  /* verilator lint_off PINCONNECTEMPTY */
  // The source index is not needed once merged
  mcb_rr_merge #(
      .N    (OUT_SOURCES),
      .WIDTH(DAT_W),
      .SEL_W(SOURCE_W)
  ) u_dat_out_merge (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid({
        cmp_dat_valid, prx_dat_out_valid && prx_dat_allowed, se_dat_out_valid, trk_dat_out_valid
      }),
      .in_ready(dat_out_source_ready),
      .in_data({
        MCB_DDAT_COMP_DATA,
        cmp_dat_txnid,
        MCB_ERR_DBID,
        MCB_STATE_I,
        1'b0,
        1'b1,
        {LINE_W{1'b0}},
        prx_dat_out_opcode,
        prx_dat_out_txnid,
        prx_dat_out_dbid,
        prx_dat_out_state,
        prx_dat_out_dirty,
        prx_dat_out_err,
        prx_dat_out_data,
        se_dat_out_opcode,
        se_dat_out_txnid,
        se_dat_out_dbid,
        se_dat_out_state,
        se_dat_out_dirty,
        se_dat_out_err,
        se_dat_out_data,
        trk_dat_out_opcode,
        trk_dat_out_txnid,
        trk_dat_out_dbid,
        trk_dat_out_state,
        trk_dat_out_dirty,
        trk_dat_out_err,
        trk_dat_out_data
      }),
      .out_valid(dat_out_valid_s0),
      .out_ready(dat_out_ready_s0),
      .out_data(dat_out_data_s0),
      .out_source()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign trk_dat_out_ready = dat_out_source_ready[0];
  assign se_dat_out_ready  = dat_out_source_ready[1];
  assign prx_dat_out_ready = dat_out_source_ready[2];
  assign cmp_dat_ready     = dat_out_source_ready[3];

  /* verilator lint_off PINCONNECTEMPTY */
  mcb_skid #(
      .WIDTH(DAT_W)
  ) u_dat_out_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(dat_out_valid_s0),
      .in_hold(1'b0),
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
      }),
      .out_next_data()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Report each CompAck and WriteData transferred to the die, with its proxy entry. Only the proxy
  // sends these two opcodes, and a WriteData txnid is its entry, 128 up for a victim.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fab_ack_sent_valid <= 1'b0;
      fab_ack_sent_entry <= {ENTRY_W{1'b0}};
      fab_wd_sent_valid  <= 1'b0;
      fab_wd_sent_entry  <= {ENTRY_W{1'b0}};
    end else begin
      fab_ack_sent_valid <= die_rsp_out_valid && die_rsp_out_ready &&
          (die_rsp_out_opcode == MCB_DRSP_COMP_ACK);
      fab_ack_sent_entry <= rsp_out_entry;
      fab_wd_sent_valid  <= die_dat_out_valid && die_dat_out_ready &&
          (die_dat_out_opcode == MCB_DDAT_WRITE_DATA);
      fab_wd_sent_entry <= die_dat_out_txnid[ENTRY_W-1:0];
    end
  end

endmodule
