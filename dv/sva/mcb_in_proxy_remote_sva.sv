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
    input logic                          prx_req_out_ready,
    input logic [                   2:0] prx_req_out_opcode,
    input logic [                   9:0] prx_req_out_txnid,
    input logic                          entry_pop,
    input logic [   $clog2(ENTRIES)-1:0] entry_index,
    input logic [           ENTRIES-1:0] ent_early,
    input logic                          remote_alloc,
    input logic [        PRESENCE_W-1:0] alloc_presence,
    input logic                          remote_home_alloc,
    input logic                          remote_home_done,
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

  // A read reaches the local home once, and only after a decision for the home phase
  logic [ENTRIES-1:0] home_decided;
  logic [ENTRIES-1:0] home_sent;
  wire read_out = prx_req_out_valid && !prx_req_out_txnid[7] && (prx_req_out_opcode != 3'd3);
  wire [IndexW-1:0] out_entry = prx_req_out_txnid[IndexW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      home_decided <= '0;
      home_sent <= '0;
    end else begin
      if (entry_pop) begin
        home_decided[entry_index] <= 1'b0;
        home_sent[entry_index] <= 1'b0;
      end
      if (remote_home_alloc) home_decided[remote_start_index] <= 1'b1;
      if (remote_home_done) home_decided[remote_grant_index] <= 1'b1;
      if (read_out && prx_req_out_ready) home_sent[out_entry] <= 1'b1;
    end
  end

  a_read_presented_once :
  assert property (@(posedge clk) disable iff (!checking) read_out |-> !home_sent[out_entry]);
  if (PRESENCE_W > 1) begin : g_decided
    a_read_decided_before_home :
    assert property (@(posedge clk) disable iff (!checking) read_out |-> home_decided[out_entry]);
  end

  // A home phase is decided once, for an active read
  a_home_decision_active :
  assert property (@(posedge clk) disable iff (!checking)
      remote_home_alloc |-> ent_valid[remote_start_index] && ent_active[remote_start_index] &&
      ent_read[remote_start_index] && !home_decided[remote_start_index]);

  // A read decided on its lookup finds no other socket present at its ALLOC
  wire [PRESENCE_W-1:0] alloc_others = alloc_presence &
      ~(PRESENCE_W'(1) << ent_link[2*remote_start_index+:2]);
  a_early_alloc_alone :
  assert property (@(posedge clk) disable iff (!checking)
      remote_alloc && ent_early[remote_start_index] |-> alloc_others == '0);

  // A remote phase is decided for at least one other socket. Local snoops of the line can clear
  // all of them before the phase is offered, so its snoops go only to sockets of the decision,
  // never to the requester.
  logic [ENTRIES*PRESENCE_W-1:0] decided_q;

  always_ff @(posedge clk) begin
    if (remote_start) decided_q[PRESENCE_W*remote_start_index+:PRESENCE_W] <= alloc_others;
  end

  a_remote_decided_others :
  assert property (@(posedge clk) disable iff (!checking) remote_start |-> alloc_others != '0);
  a_remote_targets :
  assert property (@(posedge clk) disable iff (!checking)
      se_req_valid && (se_req_kind != 2'd0) |->
      ((se_req_targets & ~decided_q[PRESENCE_W*se_req_entry[IndexW-1:0]+:PRESENCE_W]) == '0) &&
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
    .prx_req_out_ready (prx_req_out_ready),
    .prx_req_out_opcode(prx_req_out_opcode),
    .prx_req_out_txnid (prx_req_out_txnid),
    .entry_pop         (s0_new),
    .entry_index       (entry_index),
    .ent_early         (ent_early),
    .remote_alloc      (remote_alloc),
    .alloc_presence    (flt_rsp_presence),
    .remote_home_alloc (remote_home_alloc),
    .remote_home_done  (remote_home_done),
    .se_req_valid      (se_req_valid),
    .se_req_kind       (se_req_kind),
    .se_req_targets    (se_req_targets),
    .se_req_entry      (se_req_entry)
);
