// Fabric port checker

module mcb_fabric_port_sva #(
    parameter integer NUM_LINKS = 1
) (
    input logic         clk,
    input logic         rst_n,
    input logic         die_req_in_ready,
    input logic         die_snp_in_ready,
    input logic         die_rsp_in_ready,
    input logic         die_dat_in_ready,
    input logic         die_req_out_valid,
    input logic         die_req_out_ready,
    input logic [ 60:0] die_req_out_payload,
    input logic         die_snp_out_valid,
    input logic         die_snp_out_ready,
    input logic [ 59:0] die_snp_out_payload,
    input logic         die_rsp_out_valid,
    input logic         die_rsp_out_ready,
    input logic [ 24:0] die_rsp_out_payload,
    input logic         die_dat_out_valid,
    input logic         die_dat_out_ready,
    input logic [537:0] die_dat_out_payload,
    input logic         req_valid_s1,
    input logic [ 15:0] dec_first_s1,
    input logic         dec_remote_s1,
    input logic         dec_local_s1,
    input logic         dec_miss_s1,
    input logic         trk_req_valid,
    input logic [  1:0] trk_req_link,
    input logic         fab_err_valid,
    input logic [  3:0] fab_err_kind,
    input logic         shadow_push,
    input logic         shadow_pop,
    input logic [  1:0] shadow_valid,
    input logic         rsp_merge_blocked,
    input logic [  3:0] rsp_source_valid,
    input logic [  3:0] rsp_source_ready,
    input logic         se_snp_hold,
    input logic [  3:0] report_want,
    input logic [  3:0] report_grant
);

  localparam logic [3:0] KindDecodeMiss = 4'd1;
  localparam logic [3:0] KindDecodeLocal = 4'd2;
  localparam logic [3:0] KindProtocol = 4'd5;

  // Hold die outputs until taken
  a_req_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      die_req_out_valid && !die_req_out_ready |=> die_req_out_valid && $stable(
      die_req_out_payload
  ));
  a_snp_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      die_snp_out_valid && !die_snp_out_ready |=> die_snp_out_valid && $stable(
      die_snp_out_payload
  ));
  a_rsp_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      die_rsp_out_valid && !die_rsp_out_ready |=> die_rsp_out_valid && $stable(
      die_rsp_out_payload
  ));
  a_dat_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      die_dat_out_valid && !die_dat_out_ready |=> die_dat_out_valid && $stable(
      die_dat_out_payload
  ));

  // Check in reset from the first clock edge in reset
  logic reset_seen;
  /* verilator lint_off PINCONNECTEMPTY */
  mcb_sva_start u_start (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen),
      .checking  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire resetting = reset_seen && !rst_n;

  // Refuse die inputs in reset
  a_req_in_reset :
  assert property (@(posedge clk) resetting |-> !die_req_in_ready);
  a_snp_in_reset :
  assert property (@(posedge clk) resetting |-> !die_snp_in_ready);
  a_rsp_in_reset :
  assert property (@(posedge clk) resetting |-> !die_rsp_in_ready);
  a_dat_in_reset :
  assert property (@(posedge clk) resetting |-> !die_dat_in_ready);
  a_out_valid_reset :
  assert property (@(posedge clk) resetting |->
      !die_req_out_valid && !die_snp_out_valid && !die_rsp_out_valid && !die_dat_out_valid);

  // Keep the decode result one-hot
  a_first_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(dec_first_s1));
  a_result_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid_s1 |-> $onehot(
      {dec_remote_s1, dec_local_s1, dec_miss_s1}
  ));
  a_remote_has_range :
  assert property (@(posedge clk) disable iff (!rst_n) dec_remote_s1 |-> (dec_first_s1 != 16'd0));
  a_link_exists :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_req_valid |-> (32'(trk_req_link) < NUM_LINKS));

  // Report only known kinds
  a_err_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      fab_err_valid |-> (fab_err_kind == KindDecodeMiss) || (fab_err_kind == KindDecodeLocal) ||
      (fab_err_kind == KindProtocol));

  // Keep the skid shadow within two entries
  a_shadow_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_push && !shadow_pop |-> (shadow_valid != 2'b11));
  a_shadow_pop :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_pop |-> (shadow_valid != 2'b00));

  // A message held back by filter-miss answers is taken within four cycles while the die is ready
  logic [2:0] rsp_blocked_run_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_blocked_run_q <= '0;
    end else if (rsp_merge_blocked && die_rsp_out_ready) begin
      rsp_blocked_run_q <= (rsp_blocked_run_q == 3'd7) ? rsp_blocked_run_q : rsp_blocked_run_q + 3'd1;
    end else begin
      rsp_blocked_run_q <= '0;
    end
  end

  // Heads that need an error report take turns, so none waits more than three cycles
  for (genvar k = 0; k < 4; k++) begin : g_report
    a_report_turn :
    assert property (@(posedge clk) disable iff (!rst_n)
        report_want[k] && !report_grant[k] ##1 report_want[k] && !report_grant[k]
        ##1 report_want[k] && !report_grant[k] |=> !report_want[k] || report_grant[k]);
  end

  // No die snoop is taken while the snoop engine skips a lookup
  a_snp_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n) se_snp_hold |-> !die_snp_in_ready);

  a_rsp_merge_wait :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_blocked_run_q <= 3'd4);

  // Every other RSP source waits at most 19 cycles while the die is ready: 4 behind miss
  // answers and 5 for each of the three other sources ahead of it. A cycle after a die stall is
  // not counted, because the output skid may still be full in it.
  localparam int RspSourceWaitMax = 19;
  logic die_rsp_ready_last_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      die_rsp_ready_last_q <= 1'b0;
    end else begin
      die_rsp_ready_last_q <= die_rsp_out_ready;
    end
  end

  for (genvar k = 0; k < 4; k++) begin : g_rsp_source
    int wait_q;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q <= 0;
      end else if (rsp_source_valid[k] && !rsp_source_ready[k] && die_rsp_out_ready &&
                   die_rsp_ready_last_q) begin
        wait_q <= wait_q + 1;
      end else begin
        wait_q <= 0;
      end
    end

    a_rsp_source_wait :
    assert property (@(posedge clk) disable iff (!rst_n) wait_q <= RspSourceWaitMax);
  end

endmodule

bind mcb_fabric_port mcb_fabric_port_sva #(
    .NUM_LINKS(NUM_LINKS)
) u_mcb_fabric_port_sva (
    .clk(clk),
    .rst_n(rst_n),
    .die_req_in_ready(die_req_in_ready),
    .die_snp_in_ready(die_snp_in_ready),
    .die_rsp_in_ready(die_rsp_in_ready),
    .die_dat_in_ready(die_dat_in_ready),
    .die_req_out_valid(die_req_out_valid),
    .die_req_out_ready(die_req_out_ready),
    .die_req_out_payload({die_req_out_opcode, die_req_out_addr, die_req_out_txnid}),
    .die_snp_out_valid(die_snp_out_valid),
    .die_snp_out_ready(die_snp_out_ready),
    .die_snp_out_payload({die_snp_out_opcode, die_snp_out_addr, die_snp_out_txnid}),
    .die_rsp_out_valid(die_rsp_out_valid),
    .die_rsp_out_ready(die_rsp_out_ready),
    .die_rsp_out_payload({
      die_rsp_out_opcode, die_rsp_out_txnid, die_rsp_out_dbid, die_rsp_out_state, die_rsp_out_err
    }),
    .die_dat_out_valid(die_dat_out_valid),
    .die_dat_out_ready(die_dat_out_ready),
    .die_dat_out_payload({
      die_dat_out_opcode,
      die_dat_out_txnid,
      die_dat_out_dbid,
      die_dat_out_state,
      die_dat_out_dirty,
      die_dat_out_err,
      die_dat_out_data
    }),
    .req_valid_s1(u_die_in.req_valid_s1),
    .dec_first_s1(u_die_in.dec_first_s1),
    .dec_remote_s1(u_die_in.dec_remote_s1),
    .dec_local_s1(u_die_in.dec_local_s1),
    .dec_miss_s1(u_die_in.dec_miss_s1),
    .trk_req_valid(trk_req_valid),
    .trk_req_link(trk_req_link),
    .fab_err_valid(fab_err_valid),
    .fab_err_kind(fab_err_kind),
    .shadow_push(die_req_in_valid && die_req_in_ready),
    .shadow_pop(u_die_in.req_valid_s1 && u_die_in.req_ready_s1),
    .shadow_valid(u_die_in.u_error.shadow_valid_q),
    .rsp_merge_blocked(u_die_out.rsp_merge_blocked),
    .rsp_source_valid({
      u_die_out.cmp_rsp_valid, prx_rsp_out_valid, se_rsp_out_valid, trk_rsp_out_valid
    }),
    .rsp_source_ready({
      u_die_out.cmp_rsp_ready, prx_rsp_out_ready, se_rsp_out_ready, trk_rsp_out_ready
    }),
    .se_snp_hold(se_snp_hold),
    .report_want(u_die_in.report_want_s1),
    .report_grant(u_die_in.report_grant_s1)
);
