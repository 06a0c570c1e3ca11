// Receive routing from the links to the units

module mcb_bridge_rx_route #(
    parameter integer NUM_LINKS = 1
) (
    input wire clk,
    input wire rst_n,

    // Link receivers
    input  wire [    NUM_LINKS-1:0] lrx_req_valid,
    output wire [    NUM_LINKS-1:0] lrx_req_ready,
    input  wire [NUM_LINKS*128-1:0] lrx_req_hdr,
    input  wire [NUM_LINKS*512-1:0] lrx_req_data,
    input  wire [    NUM_LINKS-1:0] lrx_snp_valid,
    output wire [    NUM_LINKS-1:0] lrx_snp_ready,
    input  wire [NUM_LINKS*128-1:0] lrx_snp_hdr,
    input  wire [    NUM_LINKS-1:0] lrx_rsp_valid,
    output wire [    NUM_LINKS-1:0] lrx_rsp_ready,
    input  wire [NUM_LINKS*128-1:0] lrx_rsp_hdr,
    input  wire [    NUM_LINKS-1:0] lrx_dat_valid,
    output wire [    NUM_LINKS-1:0] lrx_dat_ready,
    input  wire [NUM_LINKS*128-1:0] lrx_dat_hdr,
    input  wire [NUM_LINKS*512-1:0] lrx_dat_data,

    // Remote requests and CompAck to the inbound proxy
    output wire         prx_lrx_req_valid,
    input  wire         prx_lrx_req_ready,
    output wire [127:0] prx_lrx_req_hdr,
    output wire [511:0] prx_lrx_req_data,
    output wire [  1:0] prx_lrx_req_link,
    output wire         prx_lrx_ack_valid,
    input  wire         prx_lrx_ack_ready,
    output wire [127:0] prx_lrx_ack_hdr,
    output wire [  1:0] prx_lrx_ack_link,

    // Remote snoops, Comp and CompData to the outbound tracker
    output wire         trk_lrx_snp_valid,
    input  wire         trk_lrx_snp_ready,
    output wire [127:0] trk_lrx_snp_hdr,
    output wire [  1:0] trk_lrx_snp_link,
    output wire         trk_lrx_rsp_valid,
    input  wire         trk_lrx_rsp_ready,
    output wire [127:0] trk_lrx_rsp_hdr,
    output wire [  1:0] trk_lrx_rsp_link,
    output wire         trk_lrx_dat_valid,
    input  wire         trk_lrx_dat_ready,
    output wire [127:0] trk_lrx_dat_hdr,
    output wire [511:0] trk_lrx_dat_data,
    output wire [  1:0] trk_lrx_dat_link,

    // SnpResp and SnpRespData to the snoop engine
    output wire         se_lrx_rsp_valid,
    input  wire         se_lrx_rsp_ready,
    output wire [127:0] se_lrx_rsp_hdr,
    output wire [  1:0] se_lrx_rsp_link,
    output wire         se_lrx_dat_valid,
    input  wire         se_lrx_dat_ready,
    output wire [127:0] se_lrx_dat_hdr,
    output wire [511:0] se_lrx_dat_data,
    output wire [  1:0] se_lrx_dat_link
);

  // Only the link opcodes are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mcb_flit.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer HDR_W = MCB_SLOT_W;
  localparam integer LINE_W = MCB_SLOTS * MCB_SLOT_W;
  localparam integer OP_W = MCB_LOP_W;

  // Split RSP and DAT heads by opcode
  reg [NUM_LINKS-1:0] rsp_comp;
  reg [NUM_LINKS-1:0] rsp_snp_resp;
  reg [NUM_LINKS-1:0] rsp_comp_ack;
  reg [NUM_LINKS-1:0] dat_comp_data;
  reg [NUM_LINKS-1:0] dat_snp_resp_data;

  always @* begin : classify
    integer k;
    for (k = 0; k < NUM_LINKS; k = k + 1) begin
      rsp_comp[k] = (lrx_rsp_hdr[k*HDR_W+:OP_W] == MCB_LOP_COMP);
      rsp_snp_resp[k] = (lrx_rsp_hdr[k*HDR_W+:OP_W] == MCB_LOP_SNP_RESP);
      rsp_comp_ack[k] = (lrx_rsp_hdr[k*HDR_W+:OP_W] == MCB_LOP_COMP_ACK);
      dat_comp_data[k] = (lrx_dat_hdr[k*HDR_W+:OP_W] == MCB_LOP_COMP_DATA);
      dat_snp_resp_data[k] = (lrx_dat_hdr[k*HDR_W+:OP_W] == MCB_LOP_SNP_RESP_DATA);
    end
  end

  // Merge REQ into the proxy
  mcb_rr_merge #(
      .N    (NUM_LINKS),
      .SEL_W(2),
      .WIDTH(HDR_W + LINE_W)
  ) u_req_merge (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (lrx_req_valid),
      .in_ready  (lrx_req_ready),
      .in_data   (interleave_line(lrx_req_hdr, lrx_req_data)),
      .out_valid (prx_lrx_req_valid),
      .out_ready (prx_lrx_req_ready),
      .out_data  ({prx_lrx_req_data, prx_lrx_req_hdr}),
      .out_source(prx_lrx_req_link)
  );

  // Merge SNP into the tracker
  mcb_rr_merge #(
      .N    (NUM_LINKS),
      .SEL_W(2),
      .WIDTH(HDR_W)
  ) u_snp_merge (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (lrx_snp_valid),
      .in_ready  (lrx_snp_ready),
      .in_data   (lrx_snp_hdr),
      .out_valid (trk_lrx_snp_valid),
      .out_ready (trk_lrx_snp_ready),
      .out_data  (trk_lrx_snp_hdr),
      .out_source(trk_lrx_snp_link)
  );

  // Merge Comp into the tracker
  wire [NUM_LINKS-1:0] comp_ready;

  mcb_rr_merge #(
      .N    (NUM_LINKS),
      .SEL_W(2),
      .WIDTH(HDR_W)
  ) u_comp_merge (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (lrx_rsp_valid & rsp_comp),
      .in_ready  (comp_ready),
      .in_data   (lrx_rsp_hdr),
      .out_valid (trk_lrx_rsp_valid),
      .out_ready (trk_lrx_rsp_ready),
      .out_data  (trk_lrx_rsp_hdr),
      .out_source(trk_lrx_rsp_link)
  );

  // Merge SnpResp into the snoop engine
  wire [NUM_LINKS-1:0] snp_resp_ready;

  mcb_rr_merge #(
      .N    (NUM_LINKS),
      .SEL_W(2),
      .WIDTH(HDR_W)
  ) u_snp_resp_merge (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (lrx_rsp_valid & rsp_snp_resp),
      .in_ready  (snp_resp_ready),
      .in_data   (lrx_rsp_hdr),
      .out_valid (se_lrx_rsp_valid),
      .out_ready (se_lrx_rsp_ready),
      .out_data  (se_lrx_rsp_hdr),
      .out_source(se_lrx_rsp_link)
  );

  // Merge CompAck into the proxy
  wire [NUM_LINKS-1:0] comp_ack_ready;

  mcb_rr_merge #(
      .N    (NUM_LINKS),
      .SEL_W(2),
      .WIDTH(HDR_W)
  ) u_comp_ack_merge (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (lrx_rsp_valid & rsp_comp_ack),
      .in_ready  (comp_ack_ready),
      .in_data   (lrx_rsp_hdr),
      .out_valid (prx_lrx_ack_valid),
      .out_ready (prx_lrx_ack_ready),
      .out_data  (prx_lrx_ack_hdr),
      .out_source(prx_lrx_ack_link)
  );

  // Merge CompData into the tracker
  wire [NUM_LINKS-1:0] comp_data_ready;

  mcb_rr_merge #(
      .N    (NUM_LINKS),
      .SEL_W(2),
      .WIDTH(HDR_W + LINE_W)
  ) u_comp_data_merge (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (lrx_dat_valid & dat_comp_data),
      .in_ready  (comp_data_ready),
      .in_data   (interleave_line(lrx_dat_hdr, lrx_dat_data)),
      .out_valid (trk_lrx_dat_valid),
      .out_ready (trk_lrx_dat_ready),
      .out_data  ({trk_lrx_dat_data, trk_lrx_dat_hdr}),
      .out_source(trk_lrx_dat_link)
  );

  // Merge SnpRespData into the snoop engine
  wire [NUM_LINKS-1:0] snp_resp_data_ready;

  mcb_rr_merge #(
      .N    (NUM_LINKS),
      .SEL_W(2),
      .WIDTH(HDR_W + LINE_W)
  ) u_snp_resp_data_merge (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (lrx_dat_valid & dat_snp_resp_data),
      .in_ready  (snp_resp_data_ready),
      .in_data   (interleave_line(lrx_dat_hdr, lrx_dat_data)),
      .out_valid (se_lrx_dat_valid),
      .out_ready (se_lrx_dat_ready),
      .out_data  ({se_lrx_dat_data, se_lrx_dat_hdr}),
      .out_source(se_lrx_dat_link)
  );

  // Drain RSP and DAT opcodes that no unit takes. The receiver never delivers them.
  wire [NUM_LINKS-1:0] rsp_unknown = ~(rsp_comp | rsp_snp_resp | rsp_comp_ack);
  wire [NUM_LINKS-1:0] dat_unknown = ~(dat_comp_data | dat_snp_resp_data);

  assign lrx_rsp_ready = (comp_ready & rsp_comp) | (snp_resp_ready & rsp_snp_resp) |
      (comp_ack_ready & rsp_comp_ack) | rsp_unknown;
  assign lrx_dat_ready = (comp_data_ready & dat_comp_data) |
      (snp_resp_data_ready & dat_snp_resp_data) | dat_unknown;

  // Pack each link's header and line side by side
  function [NUM_LINKS*(HDR_W+LINE_W)-1:0] interleave_line;
    input [NUM_LINKS*HDR_W-1:0] hdr;
    input [NUM_LINKS*LINE_W-1:0] line;
    integer k;
    begin
      for (k = 0; k < NUM_LINKS; k = k + 1) begin
        interleave_line[k*(HDR_W+LINE_W)+:HDR_W+LINE_W] = {
          line[k*LINE_W+:LINE_W], hdr[k*HDR_W+:HDR_W]
        };
      end
    end
  endfunction

endmodule
