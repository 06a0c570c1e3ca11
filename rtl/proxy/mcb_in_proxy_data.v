// Inbound proxy line buffers and data outputs

module mcb_in_proxy_data #(
    parameter integer ENTRIES = 128
) (
    input  wire                       clk,
    input  wire                       rst_n,
    // WriteBack lines from the link
    input  wire                       link_write_valid,
    input  wire [$clog2(ENTRIES)-1:0] link_write_index,
    input  wire [              511:0] link_write_data,
    output wire                       link_write_ready,
    // Unpresented WriteBack taken by a local snoop
    input  wire                       take_valid,
    input  wire [$clog2(ENTRIES)-1:0] take_index,
    output reg                        prx_wb_data_valid,
    output wire [              511:0] prx_wb_data,
    // Dirty back-invalidation victims
    input  wire                       victim_write_valid,
    input  wire [$clog2(ENTRIES)-1:0] victim_write_index,
    input  wire [              511:0] victim_write_data,
    // Home CompData sent at once
    input  wire                       direct_valid,
    input  wire [              127:0] direct_hdr,
    input  wire [              511:0] direct_data,
    input  wire [                1:0] direct_link,
    output wire                       direct_ready,
    // Home CompData held until the allocation ends
    input  wire                       held_write_valid,
    input  wire [$clog2(ENTRIES)-1:0] held_write_index,
    input  wire [              511:0] held_write_data,
    output wire                       held_write_ready,
    input  wire                       held_read_valid,
    input  wire [$clog2(ENTRIES)-1:0] held_read_index,
    input  wire [              127:0] held_read_hdr,
    input  wire [                1:0] held_read_link,
    input  wire                       held_read_bank,
    output wire                       held_read_take,
    // WriteData to the local home, index 128 and up for victims
    input  wire                       wd_read_valid,
    input  wire [  $clog2(ENTRIES):0] wd_read_index,
    output wire                       wd_read_take,
    // CompData to the links
    output wire                       ltx_dat_valid,
    input  wire                       ltx_dat_ready,
    output wire [              127:0] ltx_dat_hdr,
    output wire [              511:0] ltx_dat_data,
    output wire [                1:0] ltx_dat_link,
    // WriteData to the local home
    output reg                        prx_dat_out_valid,
    input  wire                       prx_dat_out_ready,
    output wire [                1:0] prx_dat_out_opcode,
    output reg  [                9:0] prx_dat_out_txnid,
    output wire [                9:0] prx_dat_out_dbid,
    output wire [                1:0] prx_dat_out_state,
    output wire                       prx_dat_out_dirty,
    output wire                       prx_dat_out_err,
    output reg  [              511:0] prx_dat_out_data
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mcb_defs.vh"
  `include "mcb_flit.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer IndexW = $clog2(ENTRIES);
  localparam integer QueueDepth = 4;
  localparam integer HdrW = MCB_HDR_DBID_LSB + MCB_TXNID_W;
  localparam integer QueueW = HdrW + 512 + 2;
  localparam integer CountW = $clog2(QueueDepth) + 1;

  // Bank 0 holds entry lines, bank 1 victim lines
  reg               take_q;
  reg  [IndexW-1:0] take_index_q;
  reg               take_forward_q;
  reg               buffer_valid_q;
  reg  [IndexW-1:0] buffer_index_q;
  reg  [     511:0] buffer_data_q;
  reg               held_landing_q;
  reg               held_bank_q;
  wire              bank1_held_read;
  reg  [  HdrW-1:0] held_hdr_q;
  reg  [       1:0] held_link_q;
  reg               wd_landing_q;
  reg               wd_bank_q;
  reg  [IndexW-1:0] wd_index_q;

  wire              bank0_take;
  wire              bank0_buffer;
  wire              bank0_link;
  wire              bank0_held_write;
  wire              bank0_held_read;
  wire              bank0_wd_read;
  wire              bank1_wd_read;
  wire              bank0_ce;
  wire              bank0_we;
  reg  [IndexW-1:0] bank0_addr;
  reg  [     511:0] bank0_wdata;
  wire [     511:0] bank0_rdata;
  wire              bank1_ce;
  wire [IndexW-1:0] bank1_addr;
  wire [     511:0] bank1_rdata;

  wire              queue_in_valid;
  wire              queue_in_ready;
  wire [QueueW-1:0] queue_in_data;
  wire [QueueW-1:0] queue_out_data;
  wire [CountW-1:0] queue_count;
  wire              wd_bank;
  // Only the low seven bits reach the txnid
  /* verilator lint_off UNUSEDSIGNAL */
  wire [IndexW+6:0] wd_entry_wide = {7'd0, wd_index_q};
  /* verilator lint_on UNUSEDSIGNAL */

  // Bank 0 port order: take read, buffered write, link write, held write, reads
  assign bank0_take = take_q;
  assign bank0_buffer = buffer_valid_q && !bank0_take;
  assign bank0_link = link_write_valid && link_write_ready && !bank0_take;
  assign bank0_held_write = held_write_valid && !bank0_take && !buffer_valid_q && !link_write_valid;
  assign held_write_ready = !bank0_take && !buffer_valid_q && !link_write_valid;
  assign bank0_held_read = held_read_valid && !held_read_bank && !bank0_take && !buffer_valid_q &&
      !link_write_valid && !held_write_valid && !held_landing_q &&
      (queue_count <= QueueDepth[CountW-1:0] - 2);
  assign wd_bank = wd_read_index[IndexW];
  assign bank0_wd_read = wd_read_valid && !wd_bank && !bank0_take && !buffer_valid_q &&
      !link_write_valid && !held_write_valid && !bank0_held_read && !prx_dat_out_valid &&
      !wd_landing_q;
  assign bank1_wd_read = wd_read_valid && wd_bank && !victim_write_valid && !prx_dat_out_valid &&
      !wd_landing_q;
  // Dirty data of a remote phase (4S) waits in bank 1, behind victim writes and
  // WriteData reads
  assign bank1_held_read = held_read_valid && held_read_bank && !victim_write_valid &&
      !bank1_wd_read && !held_landing_q &&
      (queue_count <= QueueDepth[CountW-1:0] - 2);
  assign held_read_take = bank0_held_read || bank1_held_read;
  assign wd_read_take = bank0_wd_read || bank1_wd_read;
  assign link_write_ready = !buffer_valid_q;

  assign bank0_ce = bank0_take || bank0_buffer || bank0_link || bank0_held_write ||
      bank0_held_read || bank0_wd_read;
  assign bank0_we = bank0_buffer || bank0_link || bank0_held_write;

  always @(*) begin
    bank0_addr  = wd_read_index[IndexW-1:0];
    bank0_wdata = held_write_data;
    if (bank0_take) begin
      bank0_addr = take_index_q;
    end else if (bank0_buffer) begin
      bank0_addr  = buffer_index_q;
      bank0_wdata = buffer_data_q;
    end else if (bank0_link) begin
      bank0_addr  = link_write_index;
      bank0_wdata = link_write_data;
    end else if (bank0_held_write) begin
      bank0_addr = held_write_index;
    end else if (bank0_held_read) begin
      bank0_addr = held_read_index;
    end
  end

  assign bank1_ce = victim_write_valid || bank1_wd_read || bank1_held_read;
  assign bank1_addr = victim_write_valid ? victim_write_index :
      bank1_held_read ? held_read_index : wd_read_index[IndexW-1:0];

  mcb_ram_sp #(
      .DEPTH(ENTRIES),
      .WIDTH(512)
  ) u_bank0 (
      .clk  (clk),
      .ce   (bank0_ce),
      .we   (bank0_we),
      .addr (bank0_addr),
      .wdata(bank0_wdata),
      .rdata(bank0_rdata)
  );

  mcb_ram_sp #(
      .DEPTH(ENTRIES),
      .WIDTH(512)
  ) u_bank1 (
      .clk  (clk),
      .ce   (bank1_ce),
      .we   (victim_write_valid),
      .addr (bank1_addr),
      .wdata(victim_write_data),
      .rdata(bank1_rdata)
  );

  // Park a link line that lost the port to a take read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_valid_q <= 1'b0;
    end else if (bank0_buffer) begin
      buffer_valid_q <= 1'b0;
    end else if (link_write_valid && link_write_ready && bank0_take) begin
      buffer_valid_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (link_write_valid && link_write_ready && bank0_take) begin
      buffer_index_q <= link_write_index;
      buffer_data_q  <= link_write_data;
    end
  end

  // Take reads two cycles after the request, from the parked line if it is the one
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q <= 1'b0;
      take_forward_q <= 1'b0;
      prx_wb_data_valid <= 1'b0;
    end else begin
      take_q <= take_valid;
      take_forward_q <= take_q && buffer_valid_q && (buffer_index_q == take_index_q);
      prx_wb_data_valid <= take_q;
    end
  end

  always @(posedge clk) begin
    if (take_valid) begin
      take_index_q <= take_index;
    end
  end

  assign prx_wb_data = take_forward_q ? buffer_data_q : bank0_rdata;

  // Held CompData lands in the queue the cycle after its read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_landing_q <= 1'b0;
    end else begin
      held_landing_q <= held_read_take;
    end
  end

  always @(posedge clk) begin
    if (held_read_take) begin
      held_hdr_q  <= held_read_hdr[HdrW-1:0];
      held_link_q <= held_read_link;
      held_bank_q <= bank1_held_read;
    end
  end

  // Queue only the header bits below the end of the dbid field, as a response header carries
  // zeros above it
  assign direct_ready = queue_in_ready && !held_landing_q;
  assign queue_in_valid = held_landing_q || direct_valid;
  assign queue_in_data = held_landing_q ?
      {held_link_q, held_hdr_q, held_bank_q ? bank1_rdata : bank0_rdata} :
      {direct_link, direct_hdr[HdrW-1:0], direct_data};

  // CompData queue to the links
  mcb_fifo #(
      .WIDTH(QueueW),
      .DEPTH(QueueDepth)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (queue_in_valid),
      .in_ready (queue_in_ready),
      .in_data  (queue_in_data),
      .out_valid(ltx_dat_valid),
      .out_ready(ltx_dat_ready),
      .out_data (queue_out_data),
      .count    (queue_count)
  );

  assign ltx_dat_data = queue_out_data[511:0];
  assign ltx_dat_hdr  = {{(128 - HdrW) {1'b0}}, queue_out_data[512+:HdrW]};
  assign ltx_dat_link = queue_out_data[512+HdrW+:2];

  // WriteData register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wd_landing_q <= 1'b0;
      prx_dat_out_valid <= 1'b0;
    end else begin
      wd_landing_q <= wd_read_take;
      if (wd_landing_q) begin
        prx_dat_out_valid <= 1'b1;
      end else if (prx_dat_out_ready) begin
        prx_dat_out_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (wd_read_take) begin
      wd_bank_q  <= wd_bank;
      wd_index_q <= wd_read_index[IndexW-1:0];
    end
    if (wd_landing_q) begin
      prx_dat_out_data  <= wd_bank_q ? bank1_rdata : bank0_rdata;
      prx_dat_out_txnid <= {2'b00, wd_bank_q, wd_entry_wide[6:0]};
    end
  end

  assign prx_dat_out_opcode = MCB_DDAT_WRITE_DATA;
  assign prx_dat_out_dbid = 10'd0;
  assign prx_dat_out_state = MCB_STATE_I;
  assign prx_dat_out_dirty = 1'b1;
  assign prx_dat_out_err = 1'b0;

  // Header bits above the dbid field, always zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_hdr = &{1'b0, direct_hdr[127:HdrW], held_read_hdr[127:HdrW]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
