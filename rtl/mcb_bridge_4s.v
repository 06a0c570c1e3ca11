// Four-socket bridge build

module mcb_bridge_4s #(
    parameter integer FILTER_SETS = 4096
) (
    input wire clk,
    input wire rst_n,

    // Die REQ in
    input  wire        die_req_in_valid,
    output wire        die_req_in_ready,
    input  wire [ 2:0] die_req_in_opcode,
    input  wire [47:0] die_req_in_addr,
    input  wire [ 9:0] die_req_in_txnid,

    // Die SNP in
    input  wire        die_snp_in_valid,
    output wire        die_snp_in_ready,
    input  wire [ 1:0] die_snp_in_opcode,
    input  wire [47:0] die_snp_in_addr,
    input  wire [ 9:0] die_snp_in_txnid,

    // Die RSP in
    input  wire       die_rsp_in_valid,
    output wire       die_rsp_in_ready,
    input  wire [1:0] die_rsp_in_opcode,
    input  wire [9:0] die_rsp_in_txnid,
    input  wire [9:0] die_rsp_in_dbid,
    input  wire [1:0] die_rsp_in_state,
    input  wire       die_rsp_in_err,

    // Die DAT in
    input  wire         die_dat_in_valid,
    output wire         die_dat_in_ready,
    input  wire [  1:0] die_dat_in_opcode,
    input  wire [  9:0] die_dat_in_txnid,
    input  wire [  9:0] die_dat_in_dbid,
    input  wire [  1:0] die_dat_in_state,
    input  wire         die_dat_in_dirty,
    input  wire         die_dat_in_err,
    input  wire [511:0] die_dat_in_data,

    // Die REQ out
    output wire        die_req_out_valid,
    input  wire        die_req_out_ready,
    output wire [ 2:0] die_req_out_opcode,
    output wire [47:0] die_req_out_addr,
    output wire [ 9:0] die_req_out_txnid,

    // Die SNP out
    output wire        die_snp_out_valid,
    input  wire        die_snp_out_ready,
    output wire [ 1:0] die_snp_out_opcode,
    output wire [47:0] die_snp_out_addr,
    output wire [ 9:0] die_snp_out_txnid,

    // Die RSP out
    output wire       die_rsp_out_valid,
    input  wire       die_rsp_out_ready,
    output wire [1:0] die_rsp_out_opcode,
    output wire [9:0] die_rsp_out_txnid,
    output wire [9:0] die_rsp_out_dbid,
    output wire [1:0] die_rsp_out_state,
    output wire       die_rsp_out_err,

    // Die DAT out
    output wire         die_dat_out_valid,
    input  wire         die_dat_out_ready,
    output wire [  1:0] die_dat_out_opcode,
    output wire [  9:0] die_dat_out_txnid,
    output wire [  9:0] die_dat_out_dbid,
    output wire [  1:0] die_dat_out_state,
    output wire         die_dat_out_dirty,
    output wire         die_dat_out_err,
    output wire [511:0] die_dat_out_data,

    // PHY
    output wire [   2:0] phy_tx_valid,
    output wire [1727:0] phy_tx_flit,
    input  wire [   2:0] phy_rx_valid,
    input  wire [1727:0] phy_rx_flit,

    // APB
    input  wire        apb_psel,
    input  wire        apb_penable,
    input  wire        apb_pwrite,
    input  wire [11:0] apb_paddr,
    input  wire [31:0] apb_pwdata,
    output wire [31:0] apb_prdata,
    output wire        apb_pready,
    output wire        apb_pslverr,
    output wire        irq
);

  mcb_bridge #(
      .NUM_LINKS  (3),
      .FILTER_SETS(FILTER_SETS)
  ) u_bridge (
      .clk(clk),
      .rst_n(rst_n),
      .die_req_in_valid(die_req_in_valid),
      .die_req_in_ready(die_req_in_ready),
      .die_req_in_opcode(die_req_in_opcode),
      .die_req_in_addr(die_req_in_addr),
      .die_req_in_txnid(die_req_in_txnid),
      .die_snp_in_valid(die_snp_in_valid),
      .die_snp_in_ready(die_snp_in_ready),
      .die_snp_in_opcode(die_snp_in_opcode),
      .die_snp_in_addr(die_snp_in_addr),
      .die_snp_in_txnid(die_snp_in_txnid),
      .die_rsp_in_valid(die_rsp_in_valid),
      .die_rsp_in_ready(die_rsp_in_ready),
      .die_rsp_in_opcode(die_rsp_in_opcode),
      .die_rsp_in_txnid(die_rsp_in_txnid),
      .die_rsp_in_dbid(die_rsp_in_dbid),
      .die_rsp_in_state(die_rsp_in_state),
      .die_rsp_in_err(die_rsp_in_err),
      .die_dat_in_valid(die_dat_in_valid),
      .die_dat_in_ready(die_dat_in_ready),
      .die_dat_in_opcode(die_dat_in_opcode),
      .die_dat_in_txnid(die_dat_in_txnid),
      .die_dat_in_dbid(die_dat_in_dbid),
      .die_dat_in_state(die_dat_in_state),
      .die_dat_in_dirty(die_dat_in_dirty),
      .die_dat_in_err(die_dat_in_err),
      .die_dat_in_data(die_dat_in_data),
      .die_req_out_valid(die_req_out_valid),
      .die_req_out_ready(die_req_out_ready),
      .die_req_out_opcode(die_req_out_opcode),
      .die_req_out_addr(die_req_out_addr),
      .die_req_out_txnid(die_req_out_txnid),
      .die_snp_out_valid(die_snp_out_valid),
      .die_snp_out_ready(die_snp_out_ready),
      .die_snp_out_opcode(die_snp_out_opcode),
      .die_snp_out_addr(die_snp_out_addr),
      .die_snp_out_txnid(die_snp_out_txnid),
      .die_rsp_out_valid(die_rsp_out_valid),
      .die_rsp_out_ready(die_rsp_out_ready),
      .die_rsp_out_opcode(die_rsp_out_opcode),
      .die_rsp_out_txnid(die_rsp_out_txnid),
      .die_rsp_out_dbid(die_rsp_out_dbid),
      .die_rsp_out_state(die_rsp_out_state),
      .die_rsp_out_err(die_rsp_out_err),
      .die_dat_out_valid(die_dat_out_valid),
      .die_dat_out_ready(die_dat_out_ready),
      .die_dat_out_opcode(die_dat_out_opcode),
      .die_dat_out_txnid(die_dat_out_txnid),
      .die_dat_out_dbid(die_dat_out_dbid),
      .die_dat_out_state(die_dat_out_state),
      .die_dat_out_dirty(die_dat_out_dirty),
      .die_dat_out_err(die_dat_out_err),
      .die_dat_out_data(die_dat_out_data),
      .phy_tx_valid(phy_tx_valid),
      .phy_tx_flit(phy_tx_flit),
      .phy_rx_valid(phy_rx_valid),
      .phy_rx_flit(phy_rx_flit),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq(irq)
  );

endmodule
