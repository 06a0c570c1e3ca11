// Valid/ready checker for the streams between units

module mcb_handshake_sva #(
    parameter int LANES = 1,
    parameter int WIDTH = 1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [      LANES-1:0] valid,
    input logic [      LANES-1:0] ready,
    input logic [LANES*WIDTH-1:0] data
);

  // Start checking after the first reset
  logic checking;
  /* verilator lint_off PINCONNECTEMPTY */
  mcb_sva_start u_start (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(),
      .checking  (checking)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A raised valid stays raised, with its data, until ready
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_valid_held :
    assert property (@(posedge clk) disable iff (!checking)
        valid[lane] && !ready[lane] |=> valid[lane]);
    a_data_stable :
    assert property (@(posedge clk) disable iff (!checking)
        valid[lane] && !ready[lane] |=> $stable(data[lane*WIDTH+:WIDTH]));
  end

endmodule

// The merged receive streams and the two merged transmit classes are checked in mcb_bridge_sva
bind mcb_bridge mcb_handshake_sva #(
    .LANES(NUM_LINKS),
    .WIDTH(HDR_W)
) u_hs_lrx_req_hdr (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .valid(lrx_req_valid),
    .ready(lrx_req_ready),
    .data (lrx_req_hdr)
);

bind mcb_bridge mcb_handshake_sva #(
    .LANES(NUM_LINKS),
    .WIDTH(LINE_W)
) u_hs_lrx_req_data (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .valid(lrx_req_valid),
    .ready(lrx_req_ready),
    .data (lrx_req_data)
);

bind mcb_bridge mcb_handshake_sva #(
    .LANES(NUM_LINKS),
    .WIDTH(HDR_W)
) u_hs_lrx_snp_hdr (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .valid(lrx_snp_valid),
    .ready(lrx_snp_ready),
    .data (lrx_snp_hdr)
);

bind mcb_bridge mcb_handshake_sva #(
    .LANES(NUM_LINKS),
    .WIDTH(HDR_W)
) u_hs_lrx_rsp_hdr (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .valid(lrx_rsp_valid),
    .ready(lrx_rsp_ready),
    .data (lrx_rsp_hdr)
);

bind mcb_bridge mcb_handshake_sva #(
    .LANES(NUM_LINKS),
    .WIDTH(HDR_W)
) u_hs_lrx_dat_hdr (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .valid(lrx_dat_valid),
    .ready(lrx_dat_ready),
    .data (lrx_dat_hdr)
);

bind mcb_bridge mcb_handshake_sva #(
    .LANES(NUM_LINKS),
    .WIDTH(LINE_W)
) u_hs_lrx_dat_data (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .valid(lrx_dat_valid),
    .ready(lrx_dat_ready),
    .data (lrx_dat_data)
);

bind mcb_bridge mcb_handshake_sva #(
    .LANES(NUM_LINKS),
    .WIDTH(HDR_W)
) u_hs_ltx_req_hdr (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .valid(ltx_req_valid),
    .ready(ltx_req_ready),
    .data (ltx_req_hdr)
);

bind mcb_bridge mcb_handshake_sva #(
    .LANES(NUM_LINKS),
    .WIDTH(LINE_W)
) u_hs_ltx_req_data (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .valid(ltx_req_valid),
    .ready(ltx_req_ready),
    .data (ltx_req_data)
);

bind mcb_bridge mcb_handshake_sva #(
    .LANES(NUM_LINKS),
    .WIDTH(HDR_W)
) u_hs_ltx_snp_hdr (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .valid(ltx_snp_valid),
    .ready(ltx_snp_ready),
    .data (ltx_snp_hdr)
);

bind mcb_bridge mcb_handshake_sva #(
    .LANES(1),
    .WIDTH(3+48+10+2)
) u_hs_trk_req (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .valid(trk_req_valid),
    .ready(trk_req_ready),
    .data ({trk_req_opcode, trk_req_addr, trk_req_txnid, trk_req_link})
);

bind mcb_bridge mcb_handshake_sva #(
    .LANES(1),
    .WIDTH(2+10+10+2+1)
) u_hs_trk_rsp_in (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .valid(trk_rsp_in_valid),
    .ready(trk_rsp_in_ready),
    .data ({trk_rsp_in_opcode, trk_rsp_in_txnid, trk_rsp_in_dbid, trk_rsp_in_state, trk_rsp_in_err})
);

bind mcb_bridge mcb_handshake_sva #(
    .LANES(1),
    .WIDTH(2+10+10+2+1+1+512)
) u_hs_trk_dat_in (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .valid(trk_dat_in_valid),
    .ready(trk_dat_in_ready),
    .data ({trk_dat_in_opcode, trk_dat_in_txnid, trk_dat_in_dbid, trk_dat_in_state, trk_dat_in_dirty, trk_dat_in_err, trk_dat_in_data})
);

bind mcb_bridge mcb_handshake_sva #(
    .LANES(1),
    .WIDTH(2+48+10)
) u_hs_trk_snp_out (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .valid(trk_snp_out_valid),
    .ready(trk_snp_out_ready),
    .data ({trk_snp_out_opcode, trk_snp_out_addr, trk_snp_out_txnid})
);

bind mcb_bridge mcb_handshake_sva #(
    .LANES(1),
    .WIDTH(2+10+10+2+1)
) u_hs_trk_rsp_out (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .valid(trk_rsp_out_valid),
    .ready(trk_rsp_out_ready),
    .data ({trk_rsp_out_opcode, trk_rsp_out_txnid, trk_rsp_out_dbid, trk_rsp_out_state, trk_rsp_out_err})
);

bind mcb_bridge mcb_handshake_sva #(
    .LANES(1),
    .WIDTH(2+10+10+2+1+1+512)
) u_hs_trk_dat_out (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .valid(trk_dat_out_valid),
    .ready(trk_dat_out_ready),
    .data ({trk_dat_out_opcode, trk_dat_out_txnid, trk_dat_out_dbid, trk_dat_out_state, trk_dat_out_dirty, trk_dat_out_err, trk_dat_out_data})
);

bind mcb_bridge mcb_handshake_sva #(
    .LANES(1),
    .WIDTH(2+10+10+2+1)
) u_hs_prx_rsp_in (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .valid(prx_rsp_in_valid),
    .ready(prx_rsp_in_ready),
    .data ({prx_rsp_in_opcode, prx_rsp_in_txnid, prx_rsp_in_dbid, prx_rsp_in_state, prx_rsp_in_err})
);

bind mcb_bridge mcb_handshake_sva #(
    .LANES(1),
    .WIDTH(2+10+10+2+1+1+512)
) u_hs_prx_dat_in (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .valid(prx_dat_in_valid),
    .ready(prx_dat_in_ready),
    .data ({prx_dat_in_opcode, prx_dat_in_txnid, prx_dat_in_dbid, prx_dat_in_state, prx_dat_in_dirty, prx_dat_in_err, prx_dat_in_data})
);

bind mcb_bridge mcb_handshake_sva #(
    .LANES(1),
    .WIDTH(3+48+10)
) u_hs_prx_req_out (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .valid(prx_req_out_valid),
    .ready(prx_req_out_ready),
    .data ({prx_req_out_opcode, prx_req_out_addr, prx_req_out_txnid})
);

bind mcb_bridge mcb_handshake_sva #(
    .LANES(1),
    .WIDTH(2+10+10+2+1)
) u_hs_prx_rsp_out (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .valid(prx_rsp_out_valid),
    .ready(prx_rsp_out_ready),
    .data ({prx_rsp_out_opcode, prx_rsp_out_txnid, prx_rsp_out_dbid, prx_rsp_out_state, prx_rsp_out_err})
);

bind mcb_bridge mcb_handshake_sva #(
    .LANES(1),
    .WIDTH(2+10+10+2+1+1+512)
) u_hs_prx_dat_out (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .valid(prx_dat_out_valid),
    .ready(prx_dat_out_ready),
    .data ({prx_dat_out_opcode, prx_dat_out_txnid, prx_dat_out_dbid, prx_dat_out_state, prx_dat_out_dirty, prx_dat_out_err, prx_dat_out_data})
);

bind mcb_bridge mcb_handshake_sva #(
    .LANES(1),
    .WIDTH(2+48+10)
) u_hs_se_snp_in (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .valid(se_snp_in_valid),
    .ready(se_snp_in_ready),
    .data ({se_snp_in_opcode, se_snp_in_addr, se_snp_in_txnid})
);

bind mcb_bridge mcb_handshake_sva #(
    .LANES(1),
    .WIDTH(2+10+10+2+1)
) u_hs_se_rsp_out (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .valid(se_rsp_out_valid),
    .ready(se_rsp_out_ready),
    .data ({se_rsp_out_opcode, se_rsp_out_txnid, se_rsp_out_dbid, se_rsp_out_state, se_rsp_out_err})
);

bind mcb_bridge mcb_handshake_sva #(
    .LANES(1),
    .WIDTH(2+10+10+2+1+1+512)
) u_hs_se_dat_out (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .valid(se_dat_out_valid),
    .ready(se_dat_out_ready),
    .data ({se_dat_out_opcode, se_dat_out_txnid, se_dat_out_dbid, se_dat_out_state, se_dat_out_dirty, se_dat_out_err, se_dat_out_data})
);

bind mcb_bridge mcb_handshake_sva #(
    .LANES(1),
    .WIDTH(128+2)
) u_hs_prx_lrx_ack (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .valid(prx_lrx_ack_valid),
    .ready(prx_lrx_ack_ready),
    .data ({prx_lrx_ack_hdr, prx_lrx_ack_link})
);

bind mcb_bridge mcb_handshake_sva #(
    .LANES(1),
    .WIDTH(128+2)
) u_hs_trk_lrx_snp (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .valid(trk_lrx_snp_valid),
    .ready(trk_lrx_snp_ready),
    .data ({trk_lrx_snp_hdr, trk_lrx_snp_link})
);

bind mcb_bridge mcb_handshake_sva #(
    .LANES(1),
    .WIDTH(128+2)
) u_hs_trk_lrx_rsp (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .valid(trk_lrx_rsp_valid),
    .ready(trk_lrx_rsp_ready),
    .data ({trk_lrx_rsp_hdr, trk_lrx_rsp_link})
);

bind mcb_bridge mcb_handshake_sva #(
    .LANES(1),
    .WIDTH(128+2)
) u_hs_se_lrx_rsp (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .valid(se_lrx_rsp_valid),
    .ready(se_lrx_rsp_ready),
    .data ({se_lrx_rsp_hdr, se_lrx_rsp_link})
);

bind mcb_bridge mcb_handshake_sva #(
    .LANES(NUM_LINKS),
    .WIDTH(HDR_W)
) u_hs_trk_ltx_req_hdr (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .valid(trk_ltx_req_valid),
    .ready(trk_ltx_req_ready),
    .data (trk_ltx_req_hdr)
);

bind mcb_bridge mcb_handshake_sva #(
    .LANES(NUM_LINKS),
    .WIDTH(LINE_W)
) u_hs_trk_ltx_req_data (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .valid(trk_ltx_req_valid),
    .ready(trk_ltx_req_ready),
    .data (trk_ltx_req_data)
);

bind mcb_bridge mcb_handshake_sva #(
    .LANES(1),
    .WIDTH(128+2)
) u_hs_trk_ltx_rsp (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .valid(trk_ltx_rsp_valid),
    .ready(trk_ltx_rsp_ready),
    .data ({trk_ltx_rsp_hdr, trk_ltx_rsp_link})
);

bind mcb_bridge mcb_handshake_sva #(
    .LANES(1),
    .WIDTH(128+512+2)
) u_hs_trk_ltx_dat (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .valid(trk_ltx_dat_valid),
    .ready(trk_ltx_dat_ready),
    .data ({trk_ltx_dat_hdr, trk_ltx_dat_data, trk_ltx_dat_link})
);

bind mcb_bridge mcb_handshake_sva #(
    .LANES(1),
    .WIDTH(128+2)
) u_hs_prx_ltx_rsp (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .valid(prx_ltx_rsp_valid),
    .ready(prx_ltx_rsp_ready),
    .data ({prx_ltx_rsp_hdr, prx_ltx_rsp_link})
);

bind mcb_bridge mcb_handshake_sva #(
    .LANES(1),
    .WIDTH(128+512+2)
) u_hs_prx_ltx_dat (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .valid(prx_ltx_dat_valid),
    .ready(prx_ltx_dat_ready),
    .data ({prx_ltx_dat_hdr, prx_ltx_dat_data, prx_ltx_dat_link})
);

bind mcb_bridge mcb_handshake_sva #(
    .LANES(1),
    .WIDTH(128+2)
) u_hs_se_ltx_snp (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .valid(se_ltx_snp_valid),
    .ready(se_ltx_snp_ready),
    .data ({se_ltx_snp_hdr, se_ltx_snp_link})
);

bind mcb_bridge mcb_handshake_sva #(
    .LANES(1),
    .WIDTH(2+48+8+PRESENCE_W+PRESENCE_W+1+1+2)
) u_hs_flt_req (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .valid(flt_req_valid),
    .ready(flt_req_ready),
    .data ({flt_req_op, flt_req_addr, flt_req_tag, flt_req_set_mask, flt_req_clear_mask, flt_req_u_write, flt_req_u_value,
            flt_req_mark, flt_req_unmark})
);

bind mcb_bridge mcb_handshake_sva #(
    .LANES(1),
    .WIDTH(48+PRESENCE_W+PRESENCE_W+1+1)
) u_hs_se_up (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .valid(se_up_valid),
    .ready(se_up_ready),
    .data ({se_up_addr, se_up_clear_mask, se_up_set_mask, se_up_u_write, se_up_u_value})
);

bind mcb_bridge mcb_handshake_sva #(
    .LANES(1),
    .WIDTH(2+48+PRESENCE_W+2+10+7)
) u_hs_se_req (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .valid(se_req_valid),
    .ready(se_req_ready),
    .data ({se_req_kind, se_req_addr, se_req_targets, se_req_fwd_link, se_req_fwd_txnid, se_req_entry})
);

// Sources of the fabric port's merge into the tracker's DAT input
bind mcb_fabric_die_in mcb_handshake_sva #(
    .LANES(2),
    .WIDTH(2+10+10+2+1+1+512)
) u_hs_trk_dat_source (
    .clk  (clk),
    .rst_n(rst_n),
    .valid({head_trk_valid_s1, rel_valid}),
    .ready({head_trk_ready_s1, rel_ready}),
    .data ({dat_data_s1, MCB_DDAT_WRITE_DATA, rel_txnid, rel_dbid, rel_state, rel_dirty, rel_err, rel_data})
);
