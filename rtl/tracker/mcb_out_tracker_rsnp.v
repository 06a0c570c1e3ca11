// Tracker remote-snoop table

module mcb_out_tracker_rsnp #(
    parameter integer NUM_LINKS    = 1,
    parameter integer ENTRIES      = 128,
    parameter integer RSNP_ENTRIES = 64,
    parameter integer RETIRES      = 4
) (
    input wire       clk,
    input wire       rst_n,
    input wire [1:0] cfg_socket_id,

    // Snoops from the links
    input  wire         lrx_snp_valid,
    output wire         lrx_snp_ready,
    input  wire [127:0] lrx_snp_hdr,
    input  wire [  1:0] lrx_snp_link,

    // Tracker entries
    input wire [                ENTRIES-1:0] ent_valid,
    input wire [             ENTRIES*42-1:0] ent_line,
    input wire [                ENTRIES-1:0] ent_wb,
    input wire [                ENTRIES-1:0] ent_evict,
    input wire [                ENTRIES-1:0] ent_wd,
    input wire [                ENTRIES-1:0] ent_partial,
    input wire [                ENTRIES-1:0] ent_answered,
    input wire                               new_valid,
    input wire [        $clog2(ENTRIES)-1:0] new_idx,
    input wire [                       41:0] new_line,
    input wire                               home_comp_valid,
    input wire [        $clog2(ENTRIES)-1:0] home_comp_idx,
    input wire                               wd_event_valid,
    input wire                               wd_event_given,
    input wire [        $clog2(ENTRIES)-1:0] wd_event_idx,
    input wire [                RETIRES-1:0] retire_valid,
    input wire [RETIRES*$clog2(ENTRIES)-1:0] retire_idx,

    // WriteBacks whose data the die has given away, and those whose buffer a snoop waits to read
    output wire [ENTRIES-1:0] ent_given,
    output wire               give_valid,
    output wire [       41:0] give_line,
    output wire [ENTRIES-1:0] ent_buffer_wait,

    // Remote snoops to the die
    output reg         trk_snp_out_valid,
    input  wire        trk_snp_out_ready,
    output reg  [ 1:0] trk_snp_out_opcode,
    output reg  [47:0] trk_snp_out_addr,
    output reg  [ 9:0] trk_snp_out_txnid,

    // Die answers
    input  wire       ans_rsp_valid,
    output wire       ans_rsp_ready,
    input  wire [9:0] ans_rsp_txnid,
    input  wire [1:0] ans_rsp_state,

    input  wire         ans_dat_valid,
    output wire         ans_dat_ready,
    input  wire [  9:0] ans_dat_txnid,
    input  wire [  1:0] ans_dat_state,
    input  wire         ans_dat_dirty,
    input  wire [511:0] ans_dat_data,

    // Line buffer reads
    output wire                       lb_rd_req,
    output wire [$clog2(ENTRIES)-1:0] lb_rd_idx,
    input  wire                       lb_rd_grant,
    input  wire [              511:0] lb_rd_data,

    // Answers to the links
    output wire         rsp_valid,
    input  wire         rsp_ready,
    output wire [127:0] rsp_hdr,
    output wire [  1:0] rsp_link,

    output wire         dat_valid,
    input  wire         dat_ready,
    output wire [127:0] dat_hdr,
    output wire [511:0] dat_data,
    output wire [  1:0] dat_link,

    output reg [NUM_LINKS-1:0] snp_credit_free,

    // Protocol errors: snoop input in slot 0, answers in slots 1 and 2
    output reg [ 2:0] err_valid,
    output reg [47:0] err_addr,
    output reg [29:0] err_id,
    output reg [ 1:0] err_link
);

  // Shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "mcb_defs.vh"
  `include "mcb_flit.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "mcb_out_tracker_hdr.vh"

  localparam integer LINE_W = MCB_LINE_ADDR_W;
  localparam integer DATA_W = MCB_LINE_W;
  localparam integer HDR_W = MCB_SLOT_W;
  localparam integer RW = $clog2(RSNP_ENTRIES);
  localparam integer TOTAL = NUM_LINKS * RSNP_ENTRIES;
  localparam integer FW = $clog2(TOTAL);
  localparam [10:0] TOTAL_ID = TOTAL[10:0];
  localparam integer PEND_W = RW + 1;
  localparam integer RSP_W = HDR_W + 2;
  localparam integer DAT_W = HDR_W + DATA_W + 2;
  localparam integer ANS_W = 25;
  localparam integer SNP_W = LINE_W + 2;

  // Granted state of forwarded data
  function automatic [1:0] fwd_state;
    input [1:0] die_op;
    input dirty;
    begin
      if (die_op == MCB_DSNP_SNP_SHARED) begin
        fwd_state = MCB_STATE_S;
      end else begin
        fwd_state = dirty ? MCB_STATE_M : MCB_STATE_E;
      end
    end
  endfunction

  // Table index of a link's entry, and the link of a table index
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the bits of the configured link count are used
  function automatic [FW-1:0] flat_of;
    input [1:0] link;
    input [RW-1:0] idx;
    reg [RW+1:0] wide;
    begin
      wide = {link, idx};
      flat_of = wide[FW-1:0];
    end
  endfunction

  function automatic [1:0] link_of;
    input [FW-1:0] flat;
    reg [RW+1:0] wide;
    begin
      wide = {{(RW + 2 - FW) {1'b0}}, flat} >> RW;
      link_of = wide[1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Fields of each entry, the line and the answer fields (opcode, txnid, fwd, fwd socket, dbid)
  reg [TOTAL*LINE_W-1:0] rs_line_q;
  reg [TOTAL*ANS_W-1:0] rs_ans_q;

  // Intake
  wire [4:0] in_opcode = lrx_snp_hdr[MCB_HDR_OP_LSB+:5];
  wire [LINE_W-1:0] in_line = lrx_snp_hdr[MCB_HDR_ADDR_LSB+MCB_LINE_OFFSET_W+:LINE_W];
  wire in_link_ok = ({30'd0, lrx_snp_link} < NUM_LINKS);
  wire              in_op_ok = (in_opcode == MCB_LOP_SNP_SHARED) ||
      (in_opcode == MCB_LOP_SNP_UNIQUE) || (in_opcode == MCB_LOP_SNP_BACK_INV);
  wire in_ok = in_op_ok && in_link_ok;
  wire [       1:0] in_die_op = (in_opcode == MCB_LOP_SNP_SHARED) ? MCB_DSNP_SNP_SHARED :
      (in_opcode == MCB_LOP_SNP_UNIQUE) ? MCB_DSNP_SNP_UNIQUE : MCB_DSNP_SNP_BACK_INV;

  wire [NUM_LINKS-1:0] free_valid;
  wire [NUM_LINKS*RW-1:0] free_idx;
  reg in_free_valid;
  reg [RW-1:0] in_free_idx;

  always @* begin : free_select
    integer l;
    in_free_valid = 1'b0;
    in_free_idx   = {RW{1'b0}};
    for (l = 0; l < NUM_LINKS; l = l + 1) begin
      if (lrx_snp_link == l[1:0]) begin
        in_free_valid = free_valid[l];
        in_free_idx   = free_idx[l*RW+:RW];
      end
    end
  end

  assign lrx_snp_ready = !in_ok || in_free_valid;
  wire             alloc_fire = lrx_snp_valid && in_ok && in_free_valid;
  wire             in_bad = lrx_snp_valid && !in_ok;
  wire [   FW-1:0] alloc_flat = flat_of(lrx_snp_link, in_free_idx);

  wire [TOTAL-1:0] alloc_sel;

  mcb_decode #(
      .N      (TOTAL),
      .INDEX_W(FW)
  ) u_alloc_decode (
      .index (alloc_flat),
      .onehot(alloc_sel)
  );

  always @(posedge clk) begin : fields
    integer t;
    for (t = 0; t < TOTAL; t = t + 1) begin
      if (alloc_fire && alloc_sel[t]) begin
        rs_line_q[t*LINE_W+:LINE_W] <= in_line;
        rs_ans_q[t*ANS_W+:ANS_W] <= {
          in_die_op,
          lrx_snp_hdr[MCB_HDR_TXNID_LSB+:10],
          lrx_snp_hdr[MCB_HDR_FWD_BIT],
          lrx_snp_hdr[MCB_HDR_FWD_SOCKET_LSB+:2],
          lrx_snp_hdr[MCB_HDR_DBID_LSB+:10]
        };
      end
    end
  end

  // Field views for the read selects
  reg [TOTAL*SNP_W-1:0] rs_snp_view;
  reg [TOTAL*10-1:0] rs_txnid_view;

  always @* begin : views
    integer t;
    for (t = 0; t < TOTAL; t = t + 1) begin
      rs_snp_view[t*SNP_W+:SNP_W] = {rs_ans_q[t*ANS_W+23+:2], rs_line_q[t*LINE_W+:LINE_W]};
      rs_txnid_view[t*10+:10] = rs_ans_q[t*ANS_W+13+:10];
    end
  end

  // Entry states, lookup and work picks
  reg  [NUM_LINKS-1:0] free_take;
  wire                 die_pick_valid;
  wire [       FW-1:0] die_pick_idx;
  wire                 ans_i_pick_valid;
  wire [       FW-1:0] ans_i_pick_idx;
  wire                 lb_pick_valid;
  wire [       FW-1:0] lb_pick_idx;
  wire                 die_load;
  wire                 ans_i_push;
  wire [    TOTAL-1:0] rs_sent;
  wire                 rsp_push;
  wire [       FW-1:0] rsp_flat;
  wire                 dat_take;
  wire [       FW-1:0] dat_flat;
  wire [    TOTAL-1:0] dat_sel;

  always @* begin : take_of_link
    integer l;
    for (l = 0; l < NUM_LINKS; l = l + 1) begin
      free_take[l] = alloc_fire && (lrx_snp_link == l[1:0]);
    end
  end

  mcb_out_tracker_rsnp_state #(
      .NUM_LINKS   (NUM_LINKS),
      .ENTRIES     (ENTRIES),
      .RSNP_ENTRIES(RSNP_ENTRIES),
      .RETIRES     (RETIRES),
      .LINE_W      (LINE_W)
  ) u_state (
      .clk             (clk),
      .rst_n           (rst_n),
      .free_take       (free_take),
      .free_valid      (free_valid),
      .free_idx        (free_idx),
      .alloc_valid     (alloc_fire),
      .alloc_flat      (alloc_flat),
      .alloc_line      (in_line),
      .ent_valid       (ent_valid),
      .ent_line        (ent_line),
      .ent_wb          (ent_wb),
      .ent_evict       (ent_evict),
      .ent_wd          (ent_wd),
      .ent_partial     (ent_partial),
      .ent_answered    (ent_answered),
      .new_valid       (new_valid),
      .new_idx         (new_idx),
      .new_line        (new_line),
      .ent_given       (ent_given),
      .home_comp_valid (home_comp_valid),
      .home_comp_idx   (home_comp_idx),
      .wd_event_valid  (wd_event_valid),
      .wd_event_given  (wd_event_given),
      .wd_event_idx    (wd_event_idx),
      .retire_valid    (retire_valid),
      .retire_idx      (retire_idx),
      .die_pick_valid  (die_pick_valid),
      .die_pick_idx    (die_pick_idx),
      .die_take        (die_load),
      .ans_i_pick_valid(ans_i_pick_valid),
      .ans_i_pick_idx  (ans_i_pick_idx),
      .ans_i_take      (ans_i_push),
      .lb_pick_valid   (lb_pick_valid),
      .lb_pick_idx     (lb_pick_idx),
      .lb_rd_idx       (lb_rd_idx),
      .lb_rd_grant     (lb_rd_grant),
      .rs_sent         (rs_sent),
      .rsp_push        (rsp_push),
      .rsp_flat        (rsp_flat),
      .dat_take        (dat_take),
      .dat_flat        (dat_flat),
      .dat_sel         (dat_sel),
      .rs_line         (rs_line_q),
      .give_valid_q    (give_valid),
      .give_line_q     (give_line),
      .ent_buffer_wait (ent_buffer_wait)
  );

  // Send snoops to the die
  wire [TOTAL-1:0] die_sel;
  wire [SNP_W-1:0] die_fields;

  mcb_decode #(
      .N      (TOTAL),
      .INDEX_W(FW)
  ) u_die_decode (
      .index (die_pick_idx),
      .onehot(die_sel)
  );

  mcb_onehot_mux #(
      .N    (TOTAL),
      .WIDTH(SNP_W)
  ) u_die_mux (
      .select  (die_sel),
      .in_data (rs_snp_view),
      .out_data(die_fields)
  );

  assign die_load = die_pick_valid && (!trk_snp_out_valid || trk_snp_out_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_snp_out_valid <= 1'b0;
    end else if (die_load) begin
      trk_snp_out_valid <= 1'b1;
    end else if (trk_snp_out_ready) begin
      trk_snp_out_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (die_load) begin
      trk_snp_out_opcode <= die_fields[LINE_W+:2];
      trk_snp_out_addr   <= {die_fields[LINE_W-1:0], {MCB_LINE_OFFSET_W{1'b0}}};
      trk_snp_out_txnid  <= {{(10 - FW) {1'b0}}, die_pick_idx};
    end
  end

  // Die SnpResp
  assign rsp_flat = ans_rsp_txnid[FW-1:0];
  wire rsp_ok = ({1'b0, ans_rsp_txnid} < TOTAL_ID) && rs_sent[rsp_flat];
  wire resp_q_ready;
  assign rsp_push = ans_rsp_valid && rsp_ok && resp_q_ready;
  wire rsp_bad = ans_rsp_valid && !(rsp_ok);
  assign ans_rsp_ready = !(rsp_ok) || resp_q_ready;

  // SnpResp I for an Evict in flight, or a WriteBack whose buffer already answered
  assign ans_i_push = ans_i_pick_valid && resp_q_ready && !rsp_push;

  wire [FW-1:0] resp_flat = rsp_push ? rsp_flat : ans_i_pick_idx;
  wire [TOTAL-1:0] resp_sel;
  wire [9:0] resp_txnid;

  mcb_decode #(
      .N      (TOTAL),
      .INDEX_W(FW)
  ) u_resp_decode (
      .index (resp_flat),
      .onehot(resp_sel)
  );

  mcb_onehot_mux #(
      .N    (TOTAL),
      .WIDTH(10)
  ) u_resp_mux (
      .select  (resp_sel),
      .in_data (rs_txnid_view),
      .out_data(resp_txnid)
  );

  wire [HDR_W-1:0] resp_hdr = tracker_hdr(
      MCB_LOP_SNP_RESP,
      rsp_push ? ans_rsp_state : MCB_STATE_I,
      1'b0,
      1'b0,
      cfg_socket_id,
      resp_txnid,
      {LINE_W{1'b0}}
  );

  wire resp_q_valid;
  wire resp_q_pop;
  wire [RSP_W-1:0] resp_q_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // The level is watched by the bound checker only
  wire [2:0] resp_q_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mcb_fifo #(
      .WIDTH(RSP_W),
      .DEPTH(4)
  ) u_resp_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rsp_push || ans_i_push),
      .in_ready (resp_q_ready),
      .in_data  ({link_of(resp_flat), resp_hdr}),
      .out_valid(resp_q_valid),
      .out_ready(resp_q_pop),
      .out_data (resp_q_data),
      .count    (resp_q_count)
  );

  // Die SnpRespData, relayed or forwarded
  assign dat_flat = ans_dat_txnid[FW-1:0];
  wire dat_ok = ({1'b0, ans_dat_txnid} < TOTAL_ID) && rs_sent[dat_flat];
  reg die_dat_valid_q;
  reg die_cmp_valid_q;
  reg [HDR_W-1:0] die_dat_hdr_q;
  reg [DATA_W-1:0] die_dat_data_q;
  reg [1:0] die_dat_link_q;
  reg [HDR_W-1:0] die_cmp_hdr_q;
  reg [1:0] die_cmp_link_q;
  wire die_dat_pop;
  wire die_cmp_pop;
  wire die_free = !die_dat_valid_q && !die_cmp_valid_q;
  assign dat_take = ans_dat_valid && dat_ok && die_free;
  wire dat_bad = ans_dat_valid && !dat_ok;
  assign ans_dat_ready = !dat_ok || die_free;

  wire [1:0] dat_op;
  wire [9:0] dat_txnid;
  wire dat_fwd;
  wire [1:0] dat_fwd_socket;
  wire [9:0] dat_fwd_dbid;

  mcb_decode #(
      .N      (TOTAL),
      .INDEX_W(FW)
  ) u_dat_decode (
      .index (dat_flat),
      .onehot(dat_sel)
  );

  mcb_onehot_mux #(
      .N    (TOTAL),
      .WIDTH(ANS_W)
  ) u_dat_mux (
      .select  (dat_sel),
      .in_data (rs_ans_q),
      .out_data({dat_op, dat_txnid, dat_fwd, dat_fwd_socket, dat_fwd_dbid})
  );

  reg [HDR_W-1:0] dat_fwd_hdr;

  always @* begin
    dat_fwd_hdr = tracker_hdr(
      MCB_LOP_COMP_DATA,
      fwd_state(
        dat_op, ans_dat_dirty
      ),
      1'b0,
      1'b1,
      cfg_socket_id,
      dat_fwd_dbid,
      {LINE_W{1'b0}}
    );
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      die_dat_valid_q <= 1'b0;
      die_cmp_valid_q <= 1'b0;
    end else if (dat_take) begin
      die_dat_valid_q <= 1'b1;
      die_cmp_valid_q <= dat_fwd;
    end else begin
      if (die_dat_pop) begin
        die_dat_valid_q <= 1'b0;
      end
      if (die_cmp_pop) begin
        die_cmp_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (dat_take) begin
      die_dat_data_q <= ans_dat_data;
      die_cmp_link_q <= link_of(dat_flat);
      die_cmp_hdr_q <= tracker_hdr(
          MCB_LOP_SNP_RESP,
          ans_dat_state,
          ans_dat_dirty,
          1'b1,
          cfg_socket_id,
          dat_txnid,
          {LINE_W{1'b0}}
      );
      if (dat_fwd) begin
        die_dat_hdr_q  <= dat_fwd_hdr;
        die_dat_link_q <= socket_link(dat_fwd_socket, cfg_socket_id);
      end else begin
        die_dat_hdr_q <= tracker_hdr(
            MCB_LOP_SNP_RESP_DATA,
            ans_dat_state,
            ans_dat_dirty,
            1'b0,
            cfg_socket_id,
            dat_txnid,
            {LINE_W{1'b0}}
        );
        die_dat_link_q <= link_of(dat_flat);
      end
    end
  end

  // Line buffer answers, read then sent
  reg lb_pend_q;
  reg [FW-1:0] lb_pend_flat_q;
  reg lb_dat_valid_q;
  reg lb_cmp_valid_q;
  reg [HDR_W-1:0] lb_dat_hdr_q;
  reg [DATA_W-1:0] lb_dat_data_q;
  reg [1:0] lb_dat_link_q;
  reg [HDR_W-1:0] lb_cmp_hdr_q;
  reg [1:0] lb_cmp_link_q;
  wire lb_dat_pop;
  wire lb_cmp_pop;

  assign lb_rd_req = lb_pick_valid && !lb_pend_q && !lb_dat_valid_q && !lb_cmp_valid_q;

  wire [TOTAL-1:0] lb_sel;
  wire [1:0] lb_op;
  wire [9:0] lb_snoop_txnid;
  wire lb_fwd;
  wire [1:0] lb_fwd_socket;
  wire [9:0] lb_fwd_dbid;

  mcb_decode #(
      .N      (TOTAL),
      .INDEX_W(FW)
  ) u_lb_decode (
      .index (lb_pend_flat_q),
      .onehot(lb_sel)
  );

  mcb_onehot_mux #(
      .N    (TOTAL),
      .WIDTH(ANS_W)
  ) u_lb_mux (
      .select  (lb_sel),
      .in_data (rs_ans_q),
      .out_data({lb_op, lb_snoop_txnid, lb_fwd, lb_fwd_socket, lb_fwd_dbid})
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lb_pend_q <= 1'b0;
      lb_dat_valid_q <= 1'b0;
      lb_cmp_valid_q <= 1'b0;
    end else begin
      lb_pend_q <= lb_rd_grant;
      if (lb_pend_q) begin
        lb_dat_valid_q <= 1'b1;
        lb_cmp_valid_q <= lb_fwd;
      end else begin
        if (lb_dat_pop) begin
          lb_dat_valid_q <= 1'b0;
        end
        if (lb_cmp_pop) begin
          lb_cmp_valid_q <= 1'b0;
        end
      end
    end
  end

  // The entry frees at the read, and a new snoop cannot refill it before the fields are used here.
  always @(posedge clk) begin
    if (lb_rd_grant) begin
      lb_pend_flat_q <= lb_pick_idx;
    end
    if (lb_pend_q) begin
      lb_dat_data_q <= lb_rd_data;
      lb_cmp_link_q <= link_of(lb_pend_flat_q);
      lb_cmp_hdr_q <= tracker_hdr(
          MCB_LOP_SNP_RESP, MCB_STATE_I, 1'b1, 1'b1, cfg_socket_id, lb_snoop_txnid, {LINE_W{1'b0}}
      );
      if (lb_fwd) begin
        lb_dat_hdr_q <= tracker_hdr(
            MCB_LOP_COMP_DATA,
            fwd_state(
                lb_op, 1'b1
            ),
            1'b0,
            1'b1,
            cfg_socket_id,
            lb_fwd_dbid,
            {LINE_W{1'b0}}
        );
        lb_dat_link_q <= socket_link(lb_fwd_socket, cfg_socket_id);
      end else begin
        lb_dat_hdr_q <= tracker_hdr(
            MCB_LOP_SNP_RESP_DATA,
            MCB_STATE_I,
            1'b1,
            1'b0,
            cfg_socket_id,
            lb_snoop_txnid,
            {LINE_W{1'b0}}
        );
        lb_dat_link_q <= link_of(lb_pend_flat_q);
      end
    end
  end

  // Return one SNP credit per freed entry, at most one a cycle per link
  reg [PEND_W-1:0] credit_pend_q[0:NUM_LINKS-1];
  reg [PEND_W-1:0] credit_total [0:NUM_LINKS-1];

  always @* begin : credit_sum
    integer l;
    for (l = 0; l < NUM_LINKS; l = l + 1) begin
      credit_total[l] = credit_pend_q[l];
      if (rsp_push && (link_of(rsp_flat) == l[1:0])) begin
        credit_total[l] = credit_total[l] + 1'b1;
      end
      if (dat_take && (link_of(dat_flat) == l[1:0])) begin
        credit_total[l] = credit_total[l] + 1'b1;
      end
      if (ans_i_push && (link_of(ans_i_pick_idx) == l[1:0])) begin
        credit_total[l] = credit_total[l] + 1'b1;
      end
      if (lb_rd_grant && (link_of(lb_pick_idx) == l[1:0])) begin
        credit_total[l] = credit_total[l] + 1'b1;
      end
      if (in_bad && (lrx_snp_link == l[1:0])) begin
        credit_total[l] = credit_total[l] + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin : credits
    integer l;
    if (!rst_n) begin
      snp_credit_free <= {NUM_LINKS{1'b0}};
      for (l = 0; l < NUM_LINKS; l = l + 1) begin
        credit_pend_q[l] <= {PEND_W{1'b0}};
      end
    end else begin
      for (l = 0; l < NUM_LINKS; l = l + 1) begin
        snp_credit_free[l] <= (credit_total[l] != {PEND_W{1'b0}});
        credit_pend_q[l] <= (credit_total[l] != {PEND_W{1'b0}}) ? credit_total[l] - 1'b1 :
            credit_total[l];
      end
    end
  end

  // Merge answers
  /* verilator lint_off PINCONNECTEMPTY */
  // The answers carry their own link, so the source index is not needed
  mcb_rr_merge #(
      .N    (3),
      .WIDTH(RSP_W),
      .SEL_W(2)
  ) u_rsp_merge (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid({lb_cmp_valid_q, die_cmp_valid_q, resp_q_valid}),
      .in_ready({lb_cmp_pop, die_cmp_pop, resp_q_pop}),
      .in_data({lb_cmp_link_q, lb_cmp_hdr_q, die_cmp_link_q, die_cmp_hdr_q, resp_q_data}),
      .out_valid(rsp_valid),
      .out_ready(rsp_ready),
      .out_data({rsp_link, rsp_hdr}),
      .out_source()
  );

  mcb_rr_merge #(
      .N    (2),
      .WIDTH(DAT_W),
      .SEL_W(1)
  ) u_dat_merge (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid({lb_dat_valid_q, die_dat_valid_q}),
      .in_ready({lb_dat_pop, die_dat_pop}),
      .in_data({
        lb_dat_link_q, lb_dat_data_q, lb_dat_hdr_q, die_dat_link_q, die_dat_data_q, die_dat_hdr_q
      }),
      .out_valid(dat_valid),
      .out_ready(dat_ready),
      .out_data({dat_link, dat_data, dat_hdr}),
      .out_source()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Report unexpected snoops and answers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid <= 3'd0;
      err_addr  <= 48'd0;
      err_id    <= 30'd0;
      err_link  <= 2'd0;
    end else begin
      err_valid <= {dat_bad, rsp_bad, in_bad};
      if (in_bad) begin
        err_addr    <= {in_line, {MCB_LINE_OFFSET_W{1'b0}}};
        err_id[9:0] <= lrx_snp_hdr[MCB_HDR_TXNID_LSB+:10];
        err_link    <= lrx_snp_link;
      end
      if (rsp_bad) begin
        err_id[19:10] <= ans_rsp_txnid;
      end
      if (dat_bad) begin
        err_id[29:20] <= ans_dat_txnid;
      end
    end
  end

endmodule
