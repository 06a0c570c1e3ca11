// Transmit routing from the units to the links

module mcb_bridge_tx_route #(
    parameter integer NUM_LINKS = 1
) (
    input wire clk,
    input wire rst_n,

    // Outbound tracker, REQ already split by link
    input  wire [    NUM_LINKS-1:0] trk_ltx_req_valid,
    output wire [    NUM_LINKS-1:0] trk_ltx_req_ready,
    input  wire [NUM_LINKS*128-1:0] trk_ltx_req_hdr,
    input  wire [NUM_LINKS*512-1:0] trk_ltx_req_data,
    input  wire                     trk_ltx_rsp_valid,
    output wire                     trk_ltx_rsp_ready,
    input  wire [            127:0] trk_ltx_rsp_hdr,
    input  wire [              1:0] trk_ltx_rsp_link,
    input  wire                     trk_ltx_dat_valid,
    output wire                     trk_ltx_dat_ready,
    input  wire [            127:0] trk_ltx_dat_hdr,
    input  wire [            511:0] trk_ltx_dat_data,
    input  wire [              1:0] trk_ltx_dat_link,

    // Inbound proxy
    input  wire         prx_ltx_rsp_valid,
    output wire         prx_ltx_rsp_ready,
    input  wire [127:0] prx_ltx_rsp_hdr,
    input  wire [  1:0] prx_ltx_rsp_link,
    input  wire         prx_ltx_dat_valid,
    output wire         prx_ltx_dat_ready,
    input  wire [127:0] prx_ltx_dat_hdr,
    input  wire [511:0] prx_ltx_dat_data,
    input  wire [  1:0] prx_ltx_dat_link,

    // Snoop engine
    input  wire         se_ltx_snp_valid,
    output wire         se_ltx_snp_ready,
    input  wire [127:0] se_ltx_snp_hdr,
    input  wire [  1:0] se_ltx_snp_link,

    // Link transmitters
    output wire [    NUM_LINKS-1:0] ltx_req_valid,
    input  wire [    NUM_LINKS-1:0] ltx_req_ready,
    output wire [NUM_LINKS*128-1:0] ltx_req_hdr,
    output wire [NUM_LINKS*512-1:0] ltx_req_data,
    output wire [    NUM_LINKS-1:0] ltx_snp_valid,
    input  wire [    NUM_LINKS-1:0] ltx_snp_ready,
    output wire [NUM_LINKS*128-1:0] ltx_snp_hdr,
    output wire [    NUM_LINKS-1:0] ltx_rsp_valid,
    input  wire [    NUM_LINKS-1:0] ltx_rsp_ready,
    output wire [NUM_LINKS*128-1:0] ltx_rsp_hdr,
    output wire [    NUM_LINKS-1:0] ltx_dat_valid,
    input  wire [    NUM_LINKS-1:0] ltx_dat_ready,
    output wire [NUM_LINKS*128-1:0] ltx_dat_hdr,
    output wire [NUM_LINKS*512-1:0] ltx_dat_data
);

  localparam integer HDR_W = 128;
  localparam integer LINE_W = 512;

  // Decode the link of every source
  wire [NUM_LINKS-1:0] trk_rsp_sel;
  wire [NUM_LINKS-1:0] trk_dat_sel;
  wire [NUM_LINKS-1:0] prx_rsp_sel;
  wire [NUM_LINKS-1:0] prx_dat_sel;
  wire [NUM_LINKS-1:0] se_snp_sel;

  // Source ready from each link's merge
  wire [NUM_LINKS-1:0] trk_rsp_taken;
  wire [NUM_LINKS-1:0] trk_dat_taken;
  wire [NUM_LINKS-1:0] prx_rsp_taken;
  wire [NUM_LINKS-1:0] prx_dat_taken;

  genvar k;
  generate
    for (k = 0; k < NUM_LINKS; k = k + 1) begin : g_link
      assign trk_rsp_sel[k] = (trk_ltx_rsp_link == k);
      assign trk_dat_sel[k] = (trk_ltx_dat_link == k);
      assign prx_rsp_sel[k] = (prx_ltx_rsp_link == k);
      assign prx_dat_sel[k] = (prx_ltx_dat_link == k);
      assign se_snp_sel[k] = (se_ltx_snp_link == k);

      // Steer REQ and SNP, one source each
      assign ltx_req_valid[k] = trk_ltx_req_valid[k];
      assign ltx_req_hdr[k*HDR_W+:HDR_W] = trk_ltx_req_hdr[k*HDR_W+:HDR_W];
      assign ltx_req_data[k*LINE_W+:LINE_W] = trk_ltx_req_data[k*LINE_W+:LINE_W];
      assign ltx_snp_valid[k] = se_ltx_snp_valid && se_snp_sel[k];
      assign ltx_snp_hdr[k*HDR_W+:HDR_W] = se_ltx_snp_hdr;

      // Merge RSP from the proxy and the tracker
      wire [1:0] rsp_ready;

      /* verilator lint_off PINCONNECTEMPTY */
      // The source index is not needed once merged
      mcb_rr_merge #(
          .N    (2),
          .WIDTH(HDR_W),
          .SEL_W(1)
      ) u_rsp_merge (
          .clk       (clk),
          .rst_n     (rst_n),
          .in_valid  ({trk_ltx_rsp_valid && trk_rsp_sel[k], prx_ltx_rsp_valid && prx_rsp_sel[k]}),
          .in_ready  (rsp_ready),
          .in_data   ({trk_ltx_rsp_hdr, prx_ltx_rsp_hdr}),
          .out_valid (ltx_rsp_valid[k]),
          .out_ready (ltx_rsp_ready[k]),
          .out_data  (ltx_rsp_hdr[k*HDR_W+:HDR_W]),
          .out_source()
      );
      /* verilator lint_on PINCONNECTEMPTY */

      assign prx_rsp_taken[k] = rsp_ready[0] && prx_rsp_sel[k];
      assign trk_rsp_taken[k] = rsp_ready[1] && trk_rsp_sel[k];

      // Merge DAT from the proxy and the tracker
      wire [1:0] dat_ready;

      /* verilator lint_off PINCONNECTEMPTY */
      // The source index is not needed once merged
      mcb_rr_merge #(
          .N    (2),
          .WIDTH(HDR_W + LINE_W),
          .SEL_W(1)
      ) u_dat_merge (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid({trk_ltx_dat_valid && trk_dat_sel[k], prx_ltx_dat_valid && prx_dat_sel[k]}),
          .in_ready(dat_ready),
          .in_data({trk_ltx_dat_data, trk_ltx_dat_hdr, prx_ltx_dat_data, prx_ltx_dat_hdr}),
          .out_valid(ltx_dat_valid[k]),
          .out_ready(ltx_dat_ready[k]),
          .out_data({ltx_dat_data[k*LINE_W+:LINE_W], ltx_dat_hdr[k*HDR_W+:HDR_W]}),
          .out_source()
      );
      /* verilator lint_on PINCONNECTEMPTY */

      assign prx_dat_taken[k] = dat_ready[0] && prx_dat_sel[k];
      assign trk_dat_taken[k] = dat_ready[1] && trk_dat_sel[k];
    end
  endgenerate

  // Ready back to each source from the link it names
  assign trk_ltx_req_ready = ltx_req_ready;
  assign se_ltx_snp_ready  = |(ltx_snp_ready & se_snp_sel);
  assign trk_ltx_rsp_ready = |trk_rsp_taken;
  assign trk_ltx_dat_ready = |trk_dat_taken;
  assign prx_ltx_rsp_ready = |prx_rsp_taken;
  assign prx_ltx_dat_ready = |prx_dat_taken;

endmodule
