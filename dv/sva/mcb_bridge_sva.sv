// Bridge top checker

module mcb_bridge_sva #(
    parameter integer NUM_LINKS = 1
) (
    input logic clk,
    input logic rst_n,
    input logic rst_sync_n,

    // Die inputs
    input logic die_req_in_ready,
    input logic die_snp_in_ready,
    input logic die_rsp_in_ready,
    input logic die_dat_in_ready,

    // Die output valids
    input logic die_req_out_valid,
    input logic die_snp_out_valid,
    input logic die_rsp_out_valid,
    input logic die_dat_out_valid,

    // PHY and APB
    input logic [NUM_LINKS-1:0] phy_tx_valid,
    input logic                 apb_pready,

    // Merged receive streams
    input logic         prx_lrx_req_valid,
    input logic         prx_lrx_req_ready,
    input logic [641:0] prx_lrx_req_payload,
    input logic         trk_lrx_dat_valid,
    input logic         trk_lrx_dat_ready,
    input logic [641:0] trk_lrx_dat_payload,
    input logic         se_lrx_dat_valid,
    input logic         se_lrx_dat_ready,
    input logic [641:0] se_lrx_dat_payload,

    // Merged transmit streams
    input logic [NUM_LINKS-1:0] ltx_rsp_valid,
    input logic [NUM_LINKS-1:0] ltx_rsp_ready,
    input logic [NUM_LINKS-1:0] ltx_dat_valid,
    input logic [NUM_LINKS-1:0] ltx_dat_ready,
    input logic [NUM_LINKS*128-1:0] ltx_rsp_hdr,
    input logic [NUM_LINKS*128-1:0] ltx_dat_hdr,
    input logic [NUM_LINKS*512-1:0] ltx_dat_data,

    // Unit link fields
    input logic       trk_ltx_rsp_valid,
    input logic [1:0] trk_ltx_rsp_link,
    input logic       trk_ltx_dat_valid,
    input logic [1:0] trk_ltx_dat_link,
    input logic       prx_ltx_rsp_valid,
    input logic [1:0] prx_ltx_rsp_link,
    input logic       prx_ltx_dat_valid,
    input logic [1:0] prx_ltx_dat_link,
    input logic       se_ltx_snp_valid,
    input logic [1:0] se_ltx_snp_link,

    // Link receiver RSP outputs
    input logic [NUM_LINKS-1:0] lrx_rsp_valid,
    input logic [NUM_LINKS-1:0] lrx_rsp_ready,

    // Receive opcodes that no unit takes
    input logic [NUM_LINKS-1:0] rsp_unrouted,
    input logic [NUM_LINKS-1:0] dat_unrouted
);

  localparam logic [2:0] Links = 3'(NUM_LINKS);

  // Start checking at the first clock edge in reset
  wire  in_reset = !(rst_n && rst_sync_n);
  logic reset_seen;
  /* verilator lint_off PINCONNECTEMPTY */
  mcb_sva_start u_start (
      .clk       (clk),
      .rst_n     (!in_reset),
      .reset_seen(reset_seen),
      .checking  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Count cycles since the internal reset was released
  logic [1:0] run_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      run_q <= 2'd0;
    end else if (run_q != 2'd3) begin
      run_q <= run_q + 2'd1;
    end
  end

  wire running = reset_seen && (run_q != 2'd0);
  wire resetting = reset_seen && in_reset;

  // Accept and drive nothing in reset
  a_in_ready_reset :
  assert property (@(posedge clk) resetting |->
      !die_req_in_ready && !die_snp_in_ready && !die_rsp_in_ready && !die_dat_in_ready);
  a_out_valid_reset :
  assert property (@(posedge clk) resetting |->
      !die_req_out_valid && !die_snp_out_valid && !die_rsp_out_valid && !die_dat_out_valid);
  a_phy_reset :
  assert property (@(posedge clk) resetting |-> (phy_tx_valid == '0));

  // Raise the APB ready exactly with the internal reset release, from its own flop
  a_pready_release :
  assert property (@(posedge clk) reset_seen |-> (apb_pready == rst_sync_n));

  // Drive a flit on every link from the first cycle after reset
  a_phy_valid :
  assert property (@(posedge clk) running |-> (&phy_tx_valid));

  // Hold merged streams until taken
  a_prx_req_hold :
  assert property (@(posedge clk) running && prx_lrx_req_valid && !prx_lrx_req_ready |=>
      prx_lrx_req_valid && $stable(
      prx_lrx_req_payload
  ));
  a_trk_dat_hold :
  assert property (@(posedge clk) running && trk_lrx_dat_valid && !trk_lrx_dat_ready |=>
      trk_lrx_dat_valid && $stable(
      trk_lrx_dat_payload
  ));
  a_se_dat_hold :
  assert property (@(posedge clk) running && se_lrx_dat_valid && !se_lrx_dat_ready |=>
      se_lrx_dat_valid && $stable(
      se_lrx_dat_payload
  ));

  genvar k;
  generate
    for (k = 0; k < NUM_LINKS; k = k + 1) begin : g_link
      a_ltx_rsp_hold :
      assert property (@(posedge clk) running && ltx_rsp_valid[k] && !ltx_rsp_ready[k] |=>
          ltx_rsp_valid[k] && $stable(
          ltx_rsp_hdr[k*128+:128]
      ));
      a_ltx_dat_hold :
      assert property (@(posedge clk) running && ltx_dat_valid[k] && !ltx_dat_ready[k] |=>
          ltx_dat_valid[k] && $stable(
          ltx_dat_hdr[k*128+:128]
      ) && $stable(
          ltx_dat_data[k*512+:512]
      ));

      // Take a link's RSP message no more than NUM_LINKS - 1 cycles after its receiver offers it
      logic [2:0] rsp_wait_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rsp_wait_q <= 3'd0;
        end else if (lrx_rsp_valid[k] && !lrx_rsp_ready[k]) begin
          rsp_wait_q <= rsp_wait_q + 3'd1;
        end else begin
          rsp_wait_q <= 3'd0;
        end
      end

      a_lrx_rsp_wait :
      assert property (@(posedge clk) running |-> rsp_wait_q < Links);
    end
  endgenerate

  // Name only links the build has
  a_trk_rsp_link :
  assert property (@(posedge clk) running && trk_ltx_rsp_valid |-> {1'b0, trk_ltx_rsp_link} < Links);
  a_trk_dat_link :
  assert property (@(posedge clk) running && trk_ltx_dat_valid |-> {1'b0, trk_ltx_dat_link} < Links);
  a_prx_rsp_link :
  assert property (@(posedge clk) running && prx_ltx_rsp_valid |-> {1'b0, prx_ltx_rsp_link} < Links);
  a_prx_dat_link :
  assert property (@(posedge clk) running && prx_ltx_dat_valid |-> {1'b0, prx_ltx_dat_link} < Links);
  a_se_snp_link :
  assert property (@(posedge clk) running && se_ltx_snp_valid |-> {1'b0, se_ltx_snp_link} < Links);

  // Receive only opcodes that a unit takes
  a_rsp_routed :
  assert property (@(posedge clk) running |-> (rsp_unrouted == '0));
  a_dat_routed :
  assert property (@(posedge clk) running |-> (dat_unrouted == '0));

endmodule

bind mcb_bridge mcb_bridge_sva #(
    .NUM_LINKS(NUM_LINKS)
) u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .rst_sync_n(rst_sync_n),
    .die_req_in_ready(die_req_in_ready),
    .die_snp_in_ready(die_snp_in_ready),
    .die_rsp_in_ready(die_rsp_in_ready),
    .die_dat_in_ready(die_dat_in_ready),
    .die_req_out_valid(die_req_out_valid),
    .die_snp_out_valid(die_snp_out_valid),
    .die_rsp_out_valid(die_rsp_out_valid),
    .die_dat_out_valid(die_dat_out_valid),
    .phy_tx_valid(phy_tx_valid),
    .apb_pready(apb_pready),
    .prx_lrx_req_valid(prx_lrx_req_valid),
    .prx_lrx_req_ready(prx_lrx_req_ready),
    .prx_lrx_req_payload({prx_lrx_req_link, prx_lrx_req_data, prx_lrx_req_hdr}),
    .trk_lrx_dat_valid(trk_lrx_dat_valid),
    .trk_lrx_dat_ready(trk_lrx_dat_ready),
    .trk_lrx_dat_payload({trk_lrx_dat_link, trk_lrx_dat_data, trk_lrx_dat_hdr}),
    .se_lrx_dat_valid(se_lrx_dat_valid),
    .se_lrx_dat_ready(se_lrx_dat_ready),
    .se_lrx_dat_payload({se_lrx_dat_link, se_lrx_dat_data, se_lrx_dat_hdr}),
    .ltx_rsp_valid(ltx_rsp_valid),
    .ltx_rsp_ready(ltx_rsp_ready),
    .ltx_dat_valid(ltx_dat_valid),
    .ltx_dat_ready(ltx_dat_ready),
    .ltx_rsp_hdr(ltx_rsp_hdr),
    .ltx_dat_hdr(ltx_dat_hdr),
    .ltx_dat_data(ltx_dat_data),
    .trk_ltx_rsp_valid(trk_ltx_rsp_valid),
    .trk_ltx_rsp_link(trk_ltx_rsp_link),
    .trk_ltx_dat_valid(trk_ltx_dat_valid),
    .trk_ltx_dat_link(trk_ltx_dat_link),
    .prx_ltx_rsp_valid(prx_ltx_rsp_valid),
    .prx_ltx_rsp_link(prx_ltx_rsp_link),
    .prx_ltx_dat_valid(prx_ltx_dat_valid),
    .prx_ltx_dat_link(prx_ltx_dat_link),
    .se_ltx_snp_valid(se_ltx_snp_valid),
    .se_ltx_snp_link(se_ltx_snp_link),
    .lrx_rsp_valid(lrx_rsp_valid),
    .lrx_rsp_ready(lrx_rsp_ready),
    .rsp_unrouted(u_rx_route.lrx_rsp_valid & u_rx_route.rsp_unknown),
    .dat_unrouted(u_rx_route.lrx_dat_valid & u_rx_route.dat_unknown)
);
