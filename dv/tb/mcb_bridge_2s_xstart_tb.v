// Gate-level reset from X

`timescale 1ns / 1ps

module mcb_bridge_2s_xstart_tb;

  parameter integer RESET_CYCLES = 8;
  parameter integer CHECK_CYCLES = 1000;
  parameter integer HALF_PERIOD_PS = 1250;

  localparam integer CONTROL_W = 12;
  localparam integer DATA_W = 3 + 48 + 10 + 2 + 48 + 10 + 2 + 10 + 10 + 2 + 1 + 2 + 10 + 10 + 2 + 1 + 1 + 512 + 576 + 32;

  reg clk;
  reg rst_n;

  // Die and PHY inputs held idle
  reg die_req_in_valid;
  reg die_snp_in_valid;
  reg die_rsp_in_valid;
  reg die_dat_in_valid;
  reg die_req_out_ready;
  reg die_snp_out_ready;
  reg die_rsp_out_ready;
  reg die_dat_out_ready;
  reg phy_rx_valid;
  reg apb_psel;
  reg apb_penable;
  reg apb_pwrite;

  wire die_req_in_ready;
  wire die_snp_in_ready;
  wire die_rsp_in_ready;
  wire die_dat_in_ready;
  wire die_req_out_valid;
  wire [2:0] die_req_out_opcode;
  wire [47:0] die_req_out_addr;
  wire [9:0] die_req_out_txnid;
  wire die_snp_out_valid;
  wire [1:0] die_snp_out_opcode;
  wire [47:0] die_snp_out_addr;
  wire [9:0] die_snp_out_txnid;
  wire die_rsp_out_valid;
  wire [1:0] die_rsp_out_opcode;
  wire [9:0] die_rsp_out_txnid;
  wire [9:0] die_rsp_out_dbid;
  wire [1:0] die_rsp_out_state;
  wire die_rsp_out_err;
  wire die_dat_out_valid;
  wire [1:0] die_dat_out_opcode;
  wire [9:0] die_dat_out_txnid;
  wire [9:0] die_dat_out_dbid;
  wire [1:0] die_dat_out_state;
  wire die_dat_out_dirty;
  wire die_dat_out_err;
  wire [511:0] die_dat_out_data;
  wire phy_tx_valid;
  wire [575:0] phy_tx_flit;
  wire [31:0] apb_prdata;
  wire apb_pready;
  wire apb_pslverr;
  wire irq;

  mcb_bridge_2s u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .die_req_in_valid(die_req_in_valid),
      .die_req_in_ready(die_req_in_ready),
      .die_req_in_opcode(3'd0),
      .die_req_in_addr(48'd0),
      .die_req_in_txnid(10'd0),
      .die_snp_in_valid(die_snp_in_valid),
      .die_snp_in_ready(die_snp_in_ready),
      .die_snp_in_opcode(2'd0),
      .die_snp_in_addr(48'd0),
      .die_snp_in_txnid(10'd0),
      .die_rsp_in_valid(die_rsp_in_valid),
      .die_rsp_in_ready(die_rsp_in_ready),
      .die_rsp_in_opcode(2'd0),
      .die_rsp_in_txnid(10'd0),
      .die_rsp_in_dbid(10'd0),
      .die_rsp_in_state(2'd0),
      .die_rsp_in_err(1'b0),
      .die_dat_in_valid(die_dat_in_valid),
      .die_dat_in_ready(die_dat_in_ready),
      .die_dat_in_opcode(2'd0),
      .die_dat_in_txnid(10'd0),
      .die_dat_in_dbid(10'd0),
      .die_dat_in_state(2'd0),
      .die_dat_in_dirty(1'b0),
      .die_dat_in_err(1'b0),
      .die_dat_in_data(512'd0),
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
      .phy_rx_flit(576'd0),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(12'd0),
      .apb_pwdata(32'd0),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq(irq)
  );

  // Group the outputs
  wire [CONTROL_W-1:0] control = {
    die_req_in_ready,
    die_snp_in_ready,
    die_rsp_in_ready,
    die_dat_in_ready,
    die_req_out_valid,
    die_snp_out_valid,
    die_rsp_out_valid,
    die_dat_out_valid,
    phy_tx_valid,
    apb_pready,
    apb_pslverr,
    irq
  };

  wire [DATA_W-1:0] data = {
    die_req_out_opcode,
    die_req_out_addr,
    die_req_out_txnid,
    die_snp_out_opcode,
    die_snp_out_addr,
    die_snp_out_txnid,
    die_rsp_out_opcode,
    die_rsp_out_txnid,
    die_rsp_out_dbid,
    die_rsp_out_state,
    die_rsp_out_err,
    die_dat_out_opcode,
    die_dat_out_txnid,
    die_dat_out_dbid,
    die_dat_out_state,
    die_dat_out_dirty,
    die_dat_out_err,
    die_dat_out_data,
    phy_tx_flit,
    apb_prdata
  };

  reg [8*18-1:0] control_name[0:CONTROL_W-1];
  integer edge_count;
  integer release_edge;
  integer checked;
  integer failures;
  integer data_unknown;
  integer data_unknown_max;
  integer index;

  // Count unknown bits of a vector
  function integer unknown_bits;
    input [DATA_W-1:0] value;
    integer i;
    begin
      unknown_bits = 0;
      for (i = 0; i < DATA_W; i = i + 1) begin
        if (value[i] === 1'bx || value[i] === 1'bz) unknown_bits = unknown_bits + 1;
      end
    end
  endfunction

  // Drive the clock
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD_PS / 1000.0) clk = ~clk;
  end

  always @(posedge clk) edge_count = edge_count + 1;

  // Hold reset, release it between edges, then wait out the check window
  initial begin
    control_name[11] = "die_req_in_ready";
    control_name[10] = "die_snp_in_ready";
    control_name[9] = "die_rsp_in_ready";
    control_name[8] = "die_dat_in_ready";
    control_name[7] = "die_req_out_valid";
    control_name[6] = "die_snp_out_valid";
    control_name[5] = "die_rsp_out_valid";
    control_name[4] = "die_dat_out_valid";
    control_name[3] = "phy_tx_valid";
    control_name[2] = "apb_pready";
    control_name[1] = "apb_pslverr";
    control_name[0] = "irq";
    edge_count = 0;
    release_edge = -1;
    checked = 0;
    failures = 0;
    data_unknown_max = 0;
    rst_n = 1'b0;
    die_req_in_valid = 1'b0;
    die_snp_in_valid = 1'b0;
    die_rsp_in_valid = 1'b0;
    die_dat_in_valid = 1'b0;
    die_req_out_ready = 1'b1;
    die_snp_out_ready = 1'b1;
    die_rsp_out_ready = 1'b1;
    die_dat_out_ready = 1'b1;
    phy_rx_valid = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    $display("xstart: every register starts at X, rst_n low for %0d rising edges", RESET_CYCLES);

    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    release_edge = edge_count;
    $display("xstart: rst_n released after edge %0d, internal reset ends at edge %0d", release_edge,
             release_edge + 2);
    $display("xstart: control outputs %0b (in reset), %0d of %0d data output bits unknown", control,
             unknown_bits(data), DATA_W);
    $fflush;

    wait (checked == CHECK_CYCLES);
    $display("xstart: checked %0d control outputs in %0d cycles from edge %0d, %0d unknown",
             CONTROL_W, checked, release_edge + 2, failures);
    $display("xstart: data outputs: %0d of %0d bits unknown at the end, at most %0d in any cycle",
             data_unknown, DATA_W, data_unknown_max);
    if (failures != 0) $fatal(1, "xstart: FAIL, %0d unknown control output samples", failures);
    $display("xstart: PASS");
    $finish;
  end

  // Check the outputs in the middle of every cycle after the reset ends
  always @(negedge clk) begin
    if (release_edge >= 0 && edge_count >= release_edge + 2 && checked < CHECK_CYCLES) begin
      for (index = 0; index < CONTROL_W; index = index + 1) begin
        if (control[index] !== 1'b0 && control[index] !== 1'b1) begin
          failures = failures + 1;
          if (failures <= 20)
            $display("xstart: %0s is %b after edge %0d", control_name[index], control[index], edge_count);
        end
      end
      data_unknown = unknown_bits(data);
      if (data_unknown > data_unknown_max) data_unknown_max = data_unknown;
      checked = checked + 1;
      if (checked % 250 == 0) begin
        $display("xstart: %0d cycles checked, %0d unknown", checked, failures);
        $fflush;
      end
    end
  end

endmodule
