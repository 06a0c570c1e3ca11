// Inbound proxy remote-phase checker

module mcb_in_proxy_remote_sva #(
    parameter int ENTRIES = 128,
    parameter int PRESENCE_W = 1
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [           ENTRIES-1:0] ent_remote,
    input logic [           ENTRIES-1:0] ent_valid,
    input logic [           ENTRIES-1:0] ent_active,
    input logic [           ENTRIES-1:0] ent_read,
    input logic [           ENTRIES-1:0] ent_backinv,
    input logic [           ENTRIES-1:0] ent_granted,
    input logic [         ENTRIES*2-1:0] ent_link,
    input logic                          remote_start,
    input logic [   $clog2(ENTRIES)-1:0] remote_start_index,
    input logic                          remote_grant,
    input logic [   $clog2(ENTRIES)-1:0] remote_grant_index,
    input logic                          prx_req_out_valid,
    input logic [                   9:0] prx_req_out_txnid,
    input logic                          se_req_valid,
    input logic [                   1:0] se_req_kind,
    input logic [        PRESENCE_W-1:0] se_req_targets,
    input logic [                   6:0] se_req_entry
);

  localparam int IndexW = $clog2(ENTRIES);

  logic checking;
  /* verilator lint_off PINCONNECTEMPTY */
  mcb_sva_start u_start (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(),
      .checking  (checking)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Remote phases belong to active reads that are not back-invalidating
  a_remote_entry :
  assert property (@(posedge clk) disable iff (!checking)
      (ent_remote & ~(ent_valid & ent_active & ent_read)) == '0);
  a_remote_not_backinv :
  assert property (@(posedge clk) disable iff (!checking)
      (ent_remote & ent_backinv) == '0);

  // A remote phase starts once, and grants at most once
  a_remote_start_idle :
  assert property (@(posedge clk) disable iff (!checking)
      remote_start |-> !ent_remote[remote_start_index]);
  a_remote_grant_once :
  assert property (@(posedge clk) disable iff (!checking)
      remote_grant |-> !ent_granted[remote_grant_index]);

  // The local home never sees a read during its remote phase
  a_remote_not_presented :
  assert property (@(posedge clk) disable iff (!checking)
      prx_req_out_valid && !prx_req_out_txnid[7] |->
      !ent_remote[prx_req_out_txnid[IndexW-1:0]]);

  // Remote-phase snoops go to at least one socket and never to the requester
  a_remote_targets :
  assert property (@(posedge clk) disable iff (!checking)
      se_req_valid && (se_req_kind != 2'd0) |-> (se_req_targets != '0) &&
      ((se_req_targets >> ent_link[2*se_req_entry[IndexW-1:0]+:2]) & 1) == 0);

endmodule

bind mcb_in_proxy mcb_in_proxy_remote_sva #(
    .ENTRIES   (ENTRIES),
    .PRESENCE_W(PRESENCE_W)
) u_remote_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .ent_remote        (ent_remote),
    .ent_valid         (ent_valid_q),
    .ent_active        (ent_active_q),
    .ent_read          (ent_read),
    .ent_backinv       (ent_backinv_q),
    .ent_granted       (ent_granted_q),
    .ent_link          (ent_link),
    .remote_start      (remote_start),
    .remote_start_index(flt_entry),
    .remote_grant      (remote_grant),
    .remote_grant_index(done_entry),
    .prx_req_out_valid (prx_req_out_valid),
    .prx_req_out_txnid (prx_req_out_txnid),
    .se_req_valid      (se_req_valid),
    .se_req_kind       (se_req_kind),
    .se_req_targets    (se_req_targets),
    .se_req_entry      (se_req_entry)
);
