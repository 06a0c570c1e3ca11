// CSR checker

module mcb_csr_sva #(
    parameter integer NUM_LINKS = 1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   apb_psel,
    input logic                   apb_penable,
    input logic                   apb_pwrite,
    input logic [           11:0] apb_paddr,
    input logic [           31:0] apb_pwdata,
    input logic                   apb_pready,
    input logic                   apb_pslverr,
    input logic [  NUM_LINKS-1:0] cfg_link_enable,
    input logic [NUM_LINKS*8-1:0] cfg_req_credits,
    input logic [           15:0] irq_status_q,
    input logic [           15:0] irq_enable_q,
    input logic [           15:0] err_status_q
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mcb_csr_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam logic [15:0] KindBits = 16'((17'd1 << (MCB_ERR_REPLAY_LIMIT + 1)) - 17'd2);

  logic [9:0] credit_sum;

  always_comb begin
    credit_sum = 10'd0;
    for (int l = 0; l < NUM_LINKS; l++) begin
      credit_sum = credit_sum + 10'(cfg_req_credits[l*8+:8]);
    end
  end

  // Follow the APB phases, an access held by a low ready included
  a_penable_needs_psel :
  assert property (@(posedge clk) disable iff (!rst_n) apb_penable |-> apb_psel);
  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && apb_penable |-> $past(
      apb_psel && (!apb_penable || !apb_pready)
  ));
  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && apb_penable |-> $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ) && (!apb_pwrite || $stable(
      apb_pwdata
  )));

  // Answer without wait states out of reset, and complete nothing in reset
  a_pready :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready);
  a_pready_reset :
  assert property (@(posedge clk) !rst_n |-> !apb_pready);
  a_pslverr_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_psel && apb_penable);

  // Keep only the error kind bits
  a_kind_bits :
  assert property (@(posedge clk) disable iff (!rst_n) ((irq_status_q | irq_enable_q | err_status_q) & ~KindBits) == 16'd0);

  // Keep the credit split legal
  a_credit_total :
  assert property (@(posedge clk) disable iff (!rst_n) credit_sum <= 10'd128);
  a_credit_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      |cfg_link_enable
  ) |-> $stable(
      cfg_req_credits
  ));

endmodule

bind mcb_csr mcb_csr_sva #(
    .NUM_LINKS(NUM_LINKS)
) u_mcb_csr_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .apb_psel       (apb_psel),
    .apb_penable    (apb_penable),
    .apb_pwrite     (apb_pwrite),
    .apb_paddr      (apb_paddr),
    .apb_pwdata     (apb_pwdata),
    .apb_pready     (apb_pready),
    .apb_pslverr    (apb_pslverr),
    .cfg_link_enable(cfg_link_enable),
    .cfg_req_credits(cfg_req_credits),
    .irq_status_q   (irq_status_q),
    .irq_enable_q   (irq_enable_q),
    .err_status_q   (err_status_q)
);
