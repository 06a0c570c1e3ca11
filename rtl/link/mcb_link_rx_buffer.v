// Link receive message buffer

module mcb_link_rx_buffer #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 128
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   in_valid,
    input  wire [      WIDTH-1:0] in_data,
    output wire                   out_valid,
    input  wire                   out_ready,
    output wire [      WIDTH-1:0] out_data,
    output wire [$clog2(DEPTH):0] count,
    output wire                   overflow
);

  localparam integer CountW = $clog2(DEPTH) + 1;
  localparam integer PtrW = $clog2(DEPTH);
  localparam integer BankDepth = DEPTH / 2;
  localparam [CountW-1:0] Full = DEPTH[CountW-1:0];

  // Occupancy of the whole buffer
  reg [CountW-1:0] fill_q;

  // Two-entry output queue, entry 0 drives the port
  reg [1:0] head_count_q;
  reg [WIDTH-1:0] head0_q;
  reg [WIDTH-1:0] head1_q;

  // Write staging ahead of the banks
  reg stage_valid_q;
  reg [WIDTH-1:0] stage_data_q;

  // Banked RAM, even entries in bank 0 and odd entries in bank 1
  reg [PtrW-1:0] write_ptr_q;
  reg [PtrW-1:0] read_ptr_q;
  reg [CountW-1:0] stored_q;
  reg read_pending_q;
  reg read_bank_q;
  wire [WIDTH-1:0] bank_rdata[0:1];

  wire pop = out_valid && out_ready;
  wire push = in_valid && (fill_q != Full);
  wire [1:0] head_left = head_count_q - {1'b0, pop};

  // Bypass the RAM when nothing older sits in it or is on its way out of it
  wire bypass = push && (stored_q == 0) && !stage_valid_q && !read_pending_q && (head_left != 2'd2);
  wire to_stage = push && !bypass;

  // Give the write its bank and hold the read a cycle on a clash
  wire write_bank = write_ptr_q[0];
  wire read_bank = read_ptr_q[0];
  wire bank_clash = stage_valid_q && (write_bank == read_bank);
  wire read_issue = (stored_q != 0) && !bank_clash && ((head_left + {1'b0, read_pending_q}) < 2'd2);

  // Load the output queue from a RAM read or the bypass
  wire head_load = read_pending_q || bypass;
  wire [WIDTH-1:0] head_data = read_pending_q ? bank_rdata[read_bank_q] : in_data;

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      localparam [0:0] BankIndex = bank;
      wire bank_write = stage_valid_q && (write_bank == BankIndex);
      wire bank_read = read_issue && (read_bank == BankIndex);

      mcb_ram_sp #(
          .DEPTH(BankDepth),
          .WIDTH(WIDTH)
      ) u_ram (
          .clk  (clk),
          .ce   (bank_write || bank_read),
          .we   (bank_write),
          .addr (bank_write ? write_ptr_q[PtrW-1:1] : read_ptr_q[PtrW-1:1]),
          .wdata(stage_data_q),
          .rdata(bank_rdata[bank])
      );
    end
  endgenerate

  // Control state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= {CountW{1'b0}};
      head_count_q <= 2'd0;
      stage_valid_q <= 1'b0;
      write_ptr_q <= {PtrW{1'b0}};
      read_ptr_q <= {PtrW{1'b0}};
      stored_q <= {CountW{1'b0}};
      read_pending_q <= 1'b0;
      read_bank_q <= 1'b0;
    end else begin
      fill_q <= fill_q + {{(CountW - 1) {1'b0}}, push} - {{(CountW - 1) {1'b0}}, pop};
      head_count_q <= head_left + {1'b0, head_load};
      stage_valid_q <= to_stage;
      if (stage_valid_q) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (read_issue) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      stored_q <= stored_q + {{(CountW - 1) {1'b0}}, stage_valid_q} -
          {{(CountW - 1) {1'b0}}, read_issue};
      read_pending_q <= read_issue;
      if (read_issue) begin
        read_bank_q <= read_bank;
      end
    end
  end

  // Output queue and staging data
  always @(posedge clk) begin
    if (pop && (head_count_q == 2'd2)) begin
      head0_q <= head1_q;
    end
    if (head_load && (head_left == 2'd0)) begin
      head0_q <= head_data;
    end
    if (head_load && (head_left == 2'd1)) begin
      head1_q <= head_data;
    end
    if (to_stage) begin
      stage_data_q <= in_data;
    end
  end

  assign out_valid = (head_count_q != 2'd0);
  assign out_data = head0_q;
  assign count = fill_q;
  assign overflow = in_valid && (fill_q == Full);

endmodule
