// Snoop engine answer path

module mcb_snoop_engine_answer #(
    parameter integer NUM_LINKS = 1,
    parameter integer ENTRIES   = 64
) (
    input wire       clk,
    input wire       rst_n,
    input wire [1:0] cfg_socket_id,

    // Entry fields
    input wire [        ENTRIES*4-1:0] ent_state,
    input wire [          ENTRIES-1:0] ent_local,
    input wire [       ENTRIES*42-1:0] ent_line,
    input wire [       ENTRIES*10-1:0] ent_txnid,
    input wire [        ENTRIES*2-1:0] ent_op,
    input wire [ENTRIES*NUM_LINKS-1:0] ent_targets,
    input wire [ENTRIES*NUM_LINKS-1:0] ent_send_left,
    input wire [ENTRIES*NUM_LINKS-1:0] ent_pending,
    input wire [ENTRIES*NUM_LINKS-1:0] ent_kept,
    input wire [          ENTRIES-1:0] ent_data,
    input wire [          ENTRIES-1:0] ent_dirty,
    input wire [          ENTRIES-1:0] ent_any_dirty,
    input wire [ENTRIES*NUM_LINKS-1:0] ent_fwd_from,
    input wire [ENTRIES*NUM_LINKS-1:0] ent_home,
    input wire [        ENTRIES*2-1:0] ent_fwd_link,
    input wire [       ENTRIES*10-1:0] ent_fwd_txnid,
    input wire [          ENTRIES-1:0] ent_err,

    // Lost sockets
    input wire [NUM_LINKS-1:0] down_q,

    // Filter-miss answer straight from the lookup
    input wire                       fast_valid,
    input wire [$clog2(ENTRIES)-1:0] fast_idx,

    // Taken WriteBack data
    input wire                       take_pop,
    input wire [$clog2(ENTRIES)-1:0] take_head_idx,
    input wire                       take_bad,
    input wire                       prx_wb_data_valid,
    input wire [              511:0] prx_wb_data,

    // Table updates
    output wire                       snd_load,
    output wire [$clog2(ENTRIES)-1:0] send_pick_idx,
    output wire [      NUM_LINKS-1:0] snd_bit,
    output wire                       ans_rsp_valid,
    output wire [$clog2(ENTRIES)-1:0] rsp_idx,
    output wire [      NUM_LINKS-1:0] rsp_bit,
    output wire                       ans_dat_valid,
    output wire [$clog2(ENTRIES)-1:0] dat_idx,
    output wire [      NUM_LINKS-1:0] dat_bit,
    output wire                       dat_dirty,
    output wire                       dat_write,
    output wire                       upd_load,
    output wire [$clog2(ENTRIES)-1:0] upd_pick_idx,
    output wire                       upd_done,
    output reg  [$clog2(ENTRIES)-1:0] up_idx_q,
    output wire                       rsp_load,
    output wire [$clog2(ENTRIES)-1:0] rsp_pick_idx,
    output wire                       fin_load,
    output wire [$clog2(ENTRIES)-1:0] fin_pick_idx,
    output wire                       free_rsp_valid,
    output reg  [$clog2(ENTRIES)-1:0] r_idx_q,
    output wire                       dat_out_fire,
    output reg  [$clog2(ENTRIES)-1:0] d_idx_q,
    output reg  [$clog2(ENTRIES)-1:0] fb_idx_q,

    // Snoops to the links
    output wire         ltx_snp_valid,
    input  wire         ltx_snp_ready,
    output wire [127:0] ltx_snp_hdr,
    output wire [  1:0] ltx_snp_link,

    // Snoop answers from the links
    input  wire         lrx_rsp_valid,
    output wire         lrx_rsp_ready,
    // Only the answer fields of the header are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [127:0] lrx_rsp_hdr,
    input  wire [127:0] lrx_dat_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  1:0] lrx_rsp_link,
    input  wire         lrx_dat_valid,
    output wire         lrx_dat_ready,
    input  wire [511:0] lrx_dat_data,
    input  wire [  1:0] lrx_dat_link,

    // Filter update
    output wire                 se_up_valid,
    input  wire                 se_up_ready,
    output wire [         47:0] se_up_addr,
    output wire [NUM_LINKS-1:0] se_up_clear_mask,
    output wire [NUM_LINKS-1:0] se_up_set_mask,
    output wire                 se_up_u_write,
    output wire                 se_up_u_value,

    // Filter-miss SnpResp to the local home, taken whenever sent
    output wire       se_miss_valid,
    output wire [9:0] se_miss_txnid,

    // SnpResp to the local home
    output wire       se_rsp_out_valid,
    input  wire       se_rsp_out_ready,
    output wire [1:0] se_rsp_out_opcode,
    output wire [9:0] se_rsp_out_txnid,
    output wire [9:0] se_rsp_out_dbid,
    output wire [1:0] se_rsp_out_state,
    output wire       se_rsp_out_err,

    // SnpRespData to the local home
    output wire         se_dat_out_valid,
    input  wire         se_dat_out_ready,
    output wire [  1:0] se_dat_out_opcode,
    output wire [  9:0] se_dat_out_txnid,
    output wire [  9:0] se_dat_out_dbid,
    output wire [  1:0] se_dat_out_state,
    output wire         se_dat_out_dirty,
    output wire         se_dat_out_err,
    output wire [511:0] se_dat_out_data,

    // Completion to the proxy
    output wire         se_done_valid,
    output wire [  6:0] se_done_entry,
    output wire         se_done_fwd_sent,
    output wire [  1:0] se_done_fwd_socket,
    output wire         se_done_dirty,
    output wire         se_done_data_valid,
    output wire [511:0] se_done_data,

    // Error reports: RSP answers in slot 0, DAT answers in slot 1, WriteBack takes in slot 2
    output reg  [  2:0] err_valid,
    output wire [ 11:0] err_kind,
    output wire [143:0] err_addr,
    output wire [ 29:0] err_id,
    output wire [  5:0] err_link
);

  // Shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "mcb_defs.vh"
  `include "mcb_flit.vh"
  `include "mcb_csr_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PW = NUM_LINKS;
  localparam integer IdxW = $clog2(ENTRIES);
  localparam integer LineW = MCB_LINE_ADDR_W;
  localparam integer OffsetW = MCB_LINE_OFFSET_W;
  localparam integer LinkW = 2;
  localparam [LinkW:0] LinkLimit = NUM_LINKS[LinkW:0];

  // Entry states
  localparam [3:0] StOut = 4'd4;
  localparam [3:0] StUpdate = 4'd5;
  localparam [3:0] StAnsRsp = 4'd7;
  localparam [3:0] StAnsDat = 4'd8;
  localparam [3:0] StDone = 4'd9;

  // Proxy request kinds
  localparam [1:0] KindBackInv = 2'd0;
  localparam [1:0] KindSharedFwd = 2'd1;
  localparam [1:0] KindUniqueFwd = 2'd3;

  function [PW-1:0] link_bit;
    input [LinkW-1:0] link;
    begin
      link_bit = {{(PW - 1) {1'b0}}, 1'b1} << link;
    end
  endfunction

  function [PW-1:0] lowest_bit;
    input [PW-1:0] mask;
    begin
      lowest_bit = mask & ~(mask -{{(PW - 1) {1'b0}}, 1'b1});
    end
  endfunction

  function [LinkW-1:0] bit_link;
    input [PW-1:0] onehot;
    integer k;
    begin
      bit_link = {LinkW{1'b0}};
      for (k = 0; k < PW; k = k + 1) begin
        if (onehot[k]) begin
          bit_link = bit_link | k[LinkW-1:0];
        end
      end
    end
  endfunction

  function [1:0] link_socket;
    input [LinkW-1:0] link;
    begin
      link_socket = (link < cfg_socket_id) ? link : link + 2'd1;
    end
  endfunction

  // Candidates of the output engines
  reg     [ENTRIES-1:0] send_vec;
  reg     [ENTRIES-1:0] upd_vec;
  reg     [ENTRIES-1:0] rsp_vec;
  reg     [ENTRIES-1:0] fin_vec;
  integer               i;

  always @* begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      send_vec[i] = (ent_state[i*4+:4] == StOut) && (ent_send_left[i*PW+:PW] != {PW{1'b0}});
      upd_vec[i]  = (ent_state[i*4+:4] == StUpdate);
      rsp_vec[i]  = (ent_state[i*4+:4] == StAnsRsp);
      fin_vec[i]  = (ent_state[i*4+:4] == StAnsDat) || (ent_state[i*4+:4] == StDone);
    end
  end

  wire send_pick_valid;
  wire upd_pick_valid;
  wire rsp_pick_valid;
  wire fin_pick_valid;

  // Snoops to the links
  reg snd_valid_q;
  reg [127:0] snd_hdr_q;
  reg [LinkW-1:0] snd_link_q;

  // A held pick whose last target link went DOWN after the pick has nothing left to send, so it
  // is not loaded and the pick is refilled in the same cycle
  wire snd_live = send_vec[send_pick_idx];
  assign snd_load = send_pick_valid && snd_live && (!snd_valid_q || ltx_snp_ready);
  wire [PW-1:0] snd_left = ent_send_left[send_pick_idx*PW+:PW];
  assign snd_bit = lowest_bit(snd_left);
  wire snd_last = ((snd_left & ~snd_bit) == {PW{1'b0}});
  wire snd_local = ent_local[send_pick_idx];
  wire [1:0] snd_op = ent_op[send_pick_idx*2+:2];
  wire [1:0] snd_fwd_link = ent_fwd_link[send_pick_idx*2+:2];
  wire snd_fwd_kind = !snd_local && ((snd_op == KindSharedFwd) || (snd_op == KindUniqueFwd));
  wire snd_fwd = snd_fwd_kind && (snd_bit == lowest_bit(ent_targets[send_pick_idx*PW+:PW]));
  wire [1:0] snd_fwd_socket = link_socket(snd_fwd_link);

  reg [4:0] snd_lop;
  always @* begin
    if (snd_local) begin
      snd_lop = (snd_op == MCB_DSNP_SNP_SHARED) ? MCB_LOP_SNP_SHARED : MCB_LOP_SNP_UNIQUE;
    end else if (snd_op == KindBackInv) begin
      snd_lop = MCB_LOP_SNP_BACK_INV;
    end else if (snd_op == KindSharedFwd) begin
      snd_lop = MCB_LOP_SNP_SHARED;
    end else begin
      snd_lop = MCB_LOP_SNP_UNIQUE;
    end
  end

  // Build the header slot
  reg [127:0] snd_hdr;
  always @* begin
    snd_hdr = 128'd0;
    snd_hdr[MCB_HDR_OP_LSB+:MCB_LOP_W] = snd_lop;
    snd_hdr[MCB_HDR_FWD_BIT] = snd_fwd;
    snd_hdr[MCB_HDR_SRC_LSB+:MCB_SOCKET_W] = cfg_socket_id;
    snd_hdr[MCB_HDR_FWD_SOCKET_LSB+:MCB_SOCKET_W] = snd_fwd ? snd_fwd_socket : 2'd0;
    snd_hdr[MCB_HDR_TXNID_LSB+:MCB_TXNID_W] = {{(MCB_TXNID_W - IdxW) {1'b0}}, send_pick_idx};
    snd_hdr[MCB_HDR_DBID_LSB+:MCB_TXNID_W] = snd_fwd ? ent_fwd_txnid[send_pick_idx*10+:10] : 10'd0;
    snd_hdr[MCB_HDR_ADDR_LSB+:MCB_ADDR_W] = {ent_line[send_pick_idx*LineW+:LineW], {OffsetW{1'b0}}};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snd_valid_q <= 1'b0;
      snd_hdr_q   <= 128'd0;
      snd_link_q  <= {LinkW{1'b0}};
    end else begin
      if (snd_load) begin
        snd_valid_q <= 1'b1;
        snd_hdr_q   <= snd_hdr;
        snd_link_q  <= bit_link(snd_bit);
      end else if (ltx_snp_ready) begin
        snd_valid_q <= 1'b0;
      end
    end
  end

  assign ltx_snp_valid = snd_valid_q;
  assign ltx_snp_hdr   = snd_hdr_q;
  assign ltx_snp_link  = snd_link_q;

  // Snoop answers from the links
  wire [MCB_TXNID_W-1:0] rsp_txnid = lrx_rsp_hdr[MCB_HDR_TXNID_LSB+:MCB_TXNID_W];
  assign rsp_idx = rsp_txnid[IdxW-1:0];
  assign rsp_bit = link_bit(lrx_rsp_link);
  wire rsp_ok = (rsp_txnid[MCB_TXNID_W-1:IdxW] == 0) &&
      ({1'b0, lrx_rsp_link} < LinkLimit) &&
      (ent_state[rsp_idx*4+:4] == StOut) &&
      ((ent_pending[rsp_idx*PW+:PW] & ~ent_send_left[rsp_idx*PW+:PW] & rsp_bit) != {PW{1'b0}});
  assign ans_rsp_valid = lrx_rsp_valid && rsp_ok;

  wire [MCB_TXNID_W-1:0] dat_txnid = lrx_dat_hdr[MCB_HDR_TXNID_LSB+:MCB_TXNID_W];
  assign dat_idx = dat_txnid[IdxW-1:0];
  assign dat_bit = link_bit(lrx_dat_link);
  wire dat_ok = (dat_txnid[MCB_TXNID_W-1:IdxW] == 0) &&
      ({1'b0, lrx_dat_link} < LinkLimit) &&
      (ent_state[dat_idx*4+:4] == StOut) &&
      ((ent_pending[dat_idx*PW+:PW] & ~ent_send_left[dat_idx*PW+:PW] & dat_bit) != {PW{1'b0}});
  assign dat_dirty = lrx_dat_hdr[MCB_HDR_DIRTY_BIT];

  // Keep the first data, and dirty data over clean
  wire dat_write_need = !ent_data[dat_idx] || (dat_dirty && !ent_dirty[dat_idx]);

  // Taken WriteBack data has no ready, so it owns the line buffer port in its cycle
  assign lrx_rsp_ready = 1'b1;
  assign lrx_dat_ready = !prx_wb_data_valid;
  wire dat_fire = lrx_dat_valid && lrx_dat_ready;
  assign ans_dat_valid = dat_fire && dat_ok;
  assign dat_write = ans_dat_valid && dat_write_need;

  // Filter update
  reg up_valid_q;
  reg [LineW-1:0] up_line_q;
  reg [PW-1:0] up_clear_q;

  assign upd_load = upd_pick_valid && (!up_valid_q || se_up_ready);
  assign upd_done = up_valid_q && se_up_ready;

  // Sockets that answered I lose presence, except those with an active read of the line
  wire [PW-1:0] upd_clear = ent_targets[upd_pick_idx*PW+:PW] & ~ent_kept[upd_pick_idx*PW+:PW] &
      ~ent_home[upd_pick_idx*PW+:PW];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_valid_q <= 1'b0;
      up_idx_q   <= {IdxW{1'b0}};
      up_line_q  <= {LineW{1'b0}};
      up_clear_q <= {PW{1'b0}};
    end else begin
      if (upd_load) begin
        up_valid_q <= 1'b1;
        up_idx_q   <= upd_pick_idx;
        up_line_q  <= ent_line[upd_pick_idx*LineW+:LineW];
        up_clear_q <= upd_clear;
      end else if (se_up_ready) begin
        up_valid_q <= 1'b0;
      end
    end
  end

  // A local-home snoop downgrades CA-B, so U is cleared
  assign se_up_valid = up_valid_q;
  assign se_up_addr = {up_line_q, {OffsetW{1'b0}}};
  assign se_up_clear_mask = up_clear_q;
  assign se_up_set_mask = {PW{1'b0}};
  assign se_up_u_write = 1'b1;
  assign se_up_u_value = 1'b0;

  // Filter-miss answer, sent only when the fabric port has room
  assign se_miss_valid = fast_valid;
  assign se_miss_txnid = ent_txnid[fast_idx*10+:10];

  // SnpResp to the local home
  reg r_valid_q;
  reg [9:0] r_txnid_q;
  reg [1:0] r_state_q;
  reg r_err_q;

  wire rsp_fire = se_rsp_out_valid && se_rsp_out_ready;
  assign rsp_load = rsp_pick_valid && (!r_valid_q || se_rsp_out_ready);
  wire [1:0] rsp_pick_state = (ent_kept[rsp_pick_idx*PW+:PW] != {PW{1'b0}}) ?
      MCB_STATE_S : MCB_STATE_I;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      r_idx_q   <= {IdxW{1'b0}};
      r_txnid_q <= 10'd0;
      r_state_q <= MCB_STATE_I;
      r_err_q   <= 1'b0;
    end else begin
      if (rsp_load) begin
        r_valid_q <= 1'b1;
        r_idx_q   <= rsp_pick_idx;
        r_txnid_q <= ent_txnid[rsp_pick_idx*10+:10];
        r_state_q <= rsp_pick_state;
        r_err_q   <= ent_err[rsp_pick_idx];
      end else if (rsp_fire) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  assign se_rsp_out_valid = r_valid_q;
  assign se_rsp_out_opcode = MCB_DRSP_SNP_RESP;
  assign se_rsp_out_txnid = r_txnid_q;
  assign se_rsp_out_dbid = 10'd0;
  assign se_rsp_out_state = r_state_q;
  assign se_rsp_out_err = r_err_q;

  assign free_rsp_valid = rsp_fire;

  // Line buffer reads: SnpRespData to the local home and completions to the proxy
  reg fb_valid_q;
  reg d_valid_q;
  reg [9:0] d_txnid_q;
  reg [1:0] d_state_q;
  reg d_dirty_q;
  reg d_err_q;
  reg [MCB_LINE_W-1:0] d_data_q;
  wire [MCB_LINE_W-1:0] ram_rdata;

  wire fb_local = ent_local[fb_idx_q];
  wire fb_consume = fb_valid_q && (!fb_local || !d_valid_q || se_dat_out_ready);
  wire port_free = !prx_wb_data_valid && !lrx_dat_valid;
  assign fin_load = fin_pick_valid && port_free && (!fb_valid_q || fb_consume);
  wire d_load = fb_consume && fb_local;
  assign dat_out_fire = d_valid_q && se_dat_out_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fb_valid_q <= 1'b0;
      fb_idx_q   <= {IdxW{1'b0}};
      d_valid_q  <= 1'b0;
      d_idx_q    <= {IdxW{1'b0}};
      d_txnid_q  <= 10'd0;
      d_state_q  <= MCB_STATE_I;
      d_dirty_q  <= 1'b0;
      d_err_q    <= 1'b0;
    end else begin
      if (fin_load) begin
        fb_valid_q <= 1'b1;
        fb_idx_q   <= fin_pick_idx;
      end else if (fb_consume) begin
        fb_valid_q <= 1'b0;
      end
      if (d_load) begin
        d_valid_q <= 1'b1;
        d_idx_q   <= fb_idx_q;
        d_txnid_q <= ent_txnid[fb_idx_q*10+:10];
        d_state_q <= (ent_kept[fb_idx_q*PW+:PW] != {PW{1'b0}}) ? MCB_STATE_S : MCB_STATE_I;
        d_dirty_q <= ent_dirty[fb_idx_q];
        d_err_q   <= ent_err[fb_idx_q];
      end else if (dat_out_fire) begin
        d_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (d_load) begin
      d_data_q <= ram_rdata;
    end
  end

  assign se_dat_out_valid = d_valid_q;
  assign se_dat_out_opcode = MCB_DDAT_SNP_RESP_DATA;
  assign se_dat_out_txnid = d_txnid_q;
  assign se_dat_out_dbid = 10'd0;
  assign se_dat_out_state = d_state_q;
  assign se_dat_out_dirty = d_dirty_q;
  assign se_dat_out_err = d_err_q;
  assign se_dat_out_data = d_data_q;

  // Completion pulse with the line buffer read
  assign se_done_valid = fb_valid_q && !fb_local;
  assign se_done_entry = ent_txnid[fb_idx_q*10+:7];
  assign se_done_fwd_sent = (ent_fwd_from[fb_idx_q*PW+:PW] != {PW{1'b0}});
  assign se_done_fwd_socket = link_socket(bit_link(ent_fwd_from[fb_idx_q*PW+:PW]));
  assign se_done_dirty = ent_any_dirty[fb_idx_q];
  assign se_done_data_valid = ent_data[fb_idx_q] && ent_dirty[fb_idx_q];
  assign se_done_data = ram_rdata;

  // Line buffers
  wire ram_write = take_pop || dat_write;
  wire [IdxW-1:0] ram_addr = take_pop ? take_head_idx : dat_write ? dat_idx : fin_pick_idx;

  mcb_ram_sp #(
      .DEPTH(ENTRIES),
      .WIDTH(MCB_LINE_W)
  ) u_line_buf (
      .clk  (clk),
      .ce   (ram_write || fin_load),
      .we   (ram_write),
      .addr (ram_addr),
      .wdata(take_pop ? prx_wb_data : lrx_dat_data),
      .rdata(ram_rdata)
  );

  // Error report. Answers still arriving from a lost socket are dropped without a report.
  wire rsp_lost = (down_q & rsp_bit) != {PW{1'b0}};
  wire dat_lost = (down_q & dat_bit) != {PW{1'b0}};
  wire rsp_bad = lrx_rsp_valid && !rsp_ok && !rsp_lost;
  wire dat_bad = dat_fire && !dat_ok && !dat_lost;

  reg [19:0] err_id_q;
  reg [3:0] err_link_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid  <= 3'd0;
      err_id_q   <= 20'd0;
      err_link_q <= 4'd0;
    end else begin
      err_valid <= {take_bad, dat_bad, rsp_bad};
      if (rsp_bad) begin
        err_id_q[9:0]   <= rsp_txnid;
        err_link_q[1:0] <= lrx_rsp_link;
      end
      if (dat_bad) begin
        err_id_q[19:10] <= dat_txnid;
        err_link_q[3:2] <= lrx_dat_link;
      end
    end
  end

  assign err_kind = {3{MCB_ERR_PROTOCOL}};
  assign err_addr = 144'd0;
  assign err_id   = {10'd0, err_id_q};
  assign err_link = {2'd0, err_link_q};

  // Every pick is registered, so the load outputs are not needed
  /* verilator lint_off PINCONNECTEMPTY */
  mcb_rr_pick #(
      .N      (ENTRIES),
      .RECHECK(1)
  ) u_send_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (send_vec),
      .take      (snd_load && snd_last),
      .load      (),
      .load_index(),
      .pick_valid(send_pick_valid),
      .pick_index(send_pick_idx)
  );

  mcb_rr_pick #(
      .N(ENTRIES)
  ) u_upd_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (upd_vec),
      .take      (upd_load),
      .load      (),
      .load_index(),
      .pick_valid(upd_pick_valid),
      .pick_index(upd_pick_idx)
  );

  mcb_rr_pick #(
      .N(ENTRIES)
  ) u_rsp_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (rsp_vec),
      .take      (rsp_load),
      .load      (),
      .load_index(),
      .pick_valid(rsp_pick_valid),
      .pick_index(rsp_pick_idx)
  );

  mcb_rr_pick #(
      .N(ENTRIES)
  ) u_fin_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (fin_vec),
      .take      (fin_load),
      .load      (),
      .load_index(),
      .pick_valid(fin_pick_valid),
      .pick_index(fin_pick_idx)
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
