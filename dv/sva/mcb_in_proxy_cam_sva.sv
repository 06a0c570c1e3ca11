// Inbound proxy snoop lookup checker

module mcb_in_proxy_cam_sva #(
    parameter int ENTRIES = 128,
    parameter int PRESENCE_W = 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  valid_s1,
    input logic [          41:0] line_s1,
    input logic [ENTRIES*42-1:0] ent_line,
    input logic [ ENTRIES*2-1:0] ent_link,
    input logic [   ENTRIES-1:0] ent_wb_wait
);

  logic checking;
  /* verilator lint_off PINCONNECTEMPTY */
  mcb_sva_start u_start (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(),
      .checking  (checking)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Count the unpresented WriteBacks of the looked-up line from each link
  logic [PRESENCE_W-1:0] wb_twice;
  always_comb begin
    for (int k = 0; k < PRESENCE_W; k++) begin
      int count;
      count = 0;
      for (int i = 0; i < ENTRIES; i++) begin
        if (ent_wb_wait[i] && (ent_line[42*i+:42] == line_s1) && (int'(ent_link[2*i+:2]) == k))
          count++;
      end
      wb_twice[k] = (count > 1);
    end
  end

  // A link has at most one, so the per-link pick by entry number is exact
  a_one_writeback_per_link :
  assert property (@(posedge clk) disable iff (!checking) valid_s1 |-> wb_twice == '0);

endmodule

bind mcb_in_proxy_cam mcb_in_proxy_cam_sva #(
    .ENTRIES   (ENTRIES),
    .PRESENCE_W(PRESENCE_W)
) u_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .valid_s1   (valid_s1),
    .line_s1    (line_s1),
    .ent_line   (ent_line),
    .ent_link   (ent_link),
    .ent_wb_wait(ent_wb_wait)
);
