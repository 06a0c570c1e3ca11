// Back-invalidation presence checker

module mcb_bridge_backinv_sva #(
    parameter integer NUM_LINKS = 1,
    parameter integer PROXY_ENTRIES = 128
) (
    input logic clk,
    input logic rst_n,

    // Proxy filter requests
    input logic                             flt_req_fire,
    input logic [                      1:0] flt_req_op,
    input logic [                     41:0] flt_req_line,
    input logic [$clog2(PROXY_ENTRIES)-1:0] flt_req_entry,
    input logic [            NUM_LINKS-1:0] flt_req_clear_mask,

    // Filter answers to the proxy
    input logic                             flt_rsp_valid,
    input logic [$clog2(PROXY_ENTRIES)-1:0] flt_rsp_entry,
    input logic [                      1:0] flt_rsp_status,
    input logic [                     41:0] flt_rsp_victim_line,
    input logic [            NUM_LINKS-1:0] flt_rsp_victim_presence,

    // Snoop-engine filter updates
    input logic                 se_up_fire,
    input logic [         41:0] se_up_line,
    input logic [NUM_LINKS-1:0] se_up_clear_mask,

    // Back-invalidations taken by the snoop engine, and their end
    input logic                             se_req_fire,
    input logic [                      1:0] se_req_kind,
    input logic [$clog2(PROXY_ENTRIES)-1:0] se_req_entry,
    input logic [            NUM_LINKS-1:0] se_req_targets,
    input logic                             se_done_valid,
    input logic [$clog2(PROXY_ENTRIES)-1:0] se_done_entry,

    // Snoops to the links
    input logic        snp_valid,
    input logic        snp_back_inv,
    input logic [41:0] snp_line,
    input logic [ 1:0] snp_link
);

  localparam int IdxW = $clog2(PROXY_ENTRIES);
  localparam logic [1:0] OpAlloc = 2'd0;
  localparam logic [1:0] StatusVictim = 2'd2;
  localparam logic [1:0] KindBackInv = 2'd0;

  // Slots of recent clears, two a cycle, so an answer sees the clears since its allocation even
  // after the allocation waited out the lookup pause bound in the filter's input slot
  localparam int History = 128;
  localparam int HistW = $clog2(History);

  // Start checking after the first reset
  logic seen;
  /* verilator lint_off PINCONNECTEMPTY */
  mcb_sva_start u_start (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(),
      .checking  (seen)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Presence clears of this cycle, from the proxy and from the snoop engine
  logic proxy_clear;
  logic snoop_clear;
  assign proxy_clear = flt_req_fire && flt_req_op != OpAlloc && flt_req_clear_mask != '0;
  assign snoop_clear = se_up_fire && se_up_clear_mask != '0;

  // Clears of this cycle that fall on a line
  function automatic logic [NUM_LINKS-1:0] clear_on(input logic [41:0] line);
    clear_on = '0;
    if (proxy_clear && flt_req_line == line) clear_on = clear_on | flt_req_clear_mask;
    if (snoop_clear && se_up_line == line) clear_on = clear_on | se_up_clear_mask;
  endfunction

  // Recent clears, two slots a cycle, stamped with their cycle
  int unsigned                                    now_q;
  logic        [      History-1:0]                hist_valid_q;
  logic        [      History-1:0][         41:0] hist_line_q;
  logic        [      History-1:0][NUM_LINKS-1:0] hist_mask_q;
  int unsigned                                    hist_time_q      [      History];
  logic        [   HistW-1:0]                hist_next_q;

  // Per proxy entry: issue cycle of its allocation, and its victim record
  int unsigned                                    issued_q         [PROXY_ENTRIES];
  logic        [PROXY_ENTRIES-1:0]                live_q;
  logic        [PROXY_ENTRIES-1:0][         41:0] line_q;
  logic        [PROXY_ENTRIES-1:0][NUM_LINKS-1:0] cleared_q;

  // Back-invalidations that the snoop engine took after a clear of their victim, and those of
  // them whose request already left the cleared sockets out, read by tests
  logic        [             15:0]                cleared_takes_q;
  logic        [             15:0]                cleared_offers_q;

  logic        [         IdxW-1:0]                answer_entry;
  logic                                           victim_chosen;
  assign answer_entry = flt_rsp_entry;
  assign victim_chosen = flt_rsp_valid && flt_rsp_status == StatusVictim && flt_rsp_victim_presence != '0;

  // Clears from the allocation's issue cycle on, from the history and this cycle
  logic [NUM_LINKS-1:0] early_clear;
  always_comb begin
    early_clear = clear_on(flt_rsp_victim_line);
    for (int h = 0; h < History; h++) begin
      if (hist_valid_q[h] && hist_time_q[h] >= issued_q[answer_entry] &&
          hist_line_q[h] == flt_rsp_victim_line)
        early_clear = early_clear | hist_mask_q[h];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= 0;
      hist_valid_q <= '0;
      hist_next_q <= '0;
      live_q <= '0;
      cleared_q <= '0;
      cleared_takes_q <= '0;
      cleared_offers_q <= '0;
      for (int p = 0; p < PROXY_ENTRIES; p++) issued_q[p] <= 0;
    end else begin
      now_q <= now_q + 1;

      // Record this cycle's clears
      hist_valid_q[hist_next_q] <= proxy_clear;
      hist_line_q[hist_next_q] <= flt_req_line;
      hist_mask_q[hist_next_q] <= flt_req_clear_mask;
      hist_time_q[hist_next_q] <= now_q;
      hist_valid_q[hist_next_q+HistW'(1)] <= snoop_clear;
      hist_line_q[hist_next_q+HistW'(1)] <= se_up_line;
      hist_mask_q[hist_next_q+HistW'(1)] <= se_up_clear_mask;
      hist_time_q[hist_next_q+HistW'(1)] <= now_q;
      hist_next_q <= hist_next_q + HistW'(2);

      if (flt_req_fire && flt_req_op == OpAlloc) issued_q[flt_req_entry] <= now_q;

      // Collect the clears on every live victim line
      for (int p = 0; p < PROXY_ENTRIES; p++) begin
        if (live_q[p]) cleared_q[p] <= cleared_q[p] | clear_on(line_q[p]);
      end

      if (se_req_fire && se_req_kind == KindBackInv && cleared_q[se_req_entry] != '0) begin
        cleared_takes_q <= cleared_takes_q + 1'b1;
        if ((se_req_targets & cleared_q[se_req_entry]) == '0)
          cleared_offers_q <= cleared_offers_q + 1'b1;
      end
      if (se_done_valid) live_q[se_done_entry] <= 1'b0;
      if (victim_chosen) begin
        live_q[answer_entry] <= 1'b1;
        line_q[answer_entry] <= flt_rsp_victim_line;
        cleared_q[answer_entry] <= early_clear;
      end
    end
  end

  // The live back-invalidation of the snooped line, if any
  logic                 snp_owned;
  logic [NUM_LINKS-1:0] snp_cleared;
  always_comb begin
    snp_owned   = 1'b0;
    snp_cleared = '0;
    for (int p = 0; p < PROXY_ENTRIES; p++) begin
      if (live_q[p] && line_q[p] == snp_line) begin
        snp_owned   = 1'b1;
        snp_cleared = snp_cleared | cleared_q[p];
      end
    end
  end

  logic [NUM_LINKS-1:0] snp_link_bit;
  assign snp_link_bit = NUM_LINKS'(1) << snp_link;

  // Every SnpBackInv belongs to a victim the proxy has on record
  a_back_inv_recorded :
  assert property (@(posedge clk) disable iff (!rst_n) seen && snp_valid && snp_back_inv |-> snp_owned);

  // A SnpBackInv never goes to a socket whose presence was cleared after its victim choice
  a_back_inv_presence :
  assert property (@(posedge clk) disable iff (!rst_n)
      seen && snp_valid && snp_back_inv |-> (snp_cleared & snp_link_bit) == '0);

  // An allocation is answered within the clear history
  a_answer_in_history :
  assert property (@(posedge clk) disable iff (!rst_n)
      seen && victim_chosen |-> now_q - issued_q[answer_entry] < History / 2);

endmodule

bind mcb_bridge mcb_bridge_backinv_sva #(
    .NUM_LINKS(NUM_LINKS),
    .PROXY_ENTRIES(PROXY_ENTRIES)
) u_backinv_sva (
    .clk(clk),
    .rst_n(rst_sync_n),
    .flt_req_fire(flt_req_valid && flt_req_ready),
    .flt_req_op(flt_req_op),
    .flt_req_line(flt_req_addr[47:6]),
    .flt_req_entry(flt_req_tag[$clog2(PROXY_ENTRIES)-1:0]),
    .flt_req_clear_mask(flt_req_clear_mask),
    .flt_rsp_valid(flt_rsp_valid),
    .flt_rsp_entry(flt_rsp_tag[$clog2(PROXY_ENTRIES)-1:0]),
    .flt_rsp_status(flt_rsp_status),
    .flt_rsp_victim_line(flt_rsp_victim_addr[47:6]),
    .flt_rsp_victim_presence(flt_rsp_victim_presence),
    .se_up_fire(se_up_valid && se_up_ready),
    .se_up_line(se_up_addr[47:6]),
    .se_up_clear_mask(se_up_clear_mask),
    .se_req_fire(se_req_valid && se_req_ready),
    .se_req_kind(se_req_kind),
    .se_req_entry(se_req_entry[$clog2(PROXY_ENTRIES)-1:0]),
    .se_req_targets(se_req_targets),
    .se_done_valid(se_done_valid),
    .se_done_entry(se_done_entry[$clog2(PROXY_ENTRIES)-1:0]),
    .snp_valid(se_ltx_snp_valid),
    .snp_back_inv(se_ltx_snp_hdr[MCB_HDR_OP_LSB+:MCB_LOP_W] == MCB_LOP_SNP_BACK_INV),
    .snp_line(se_ltx_snp_hdr[MCB_HDR_ADDR_LSB+MCB_LINE_OFFSET_W+:MCB_LINE_ADDR_W]),
    .snp_link(se_ltx_snp_link)
);
