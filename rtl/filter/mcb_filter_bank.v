// Filter RAM bank

module mcb_filter_bank #(
    parameter integer ROWS   = 1024,
    parameter integer WORD_W = 543,
    parameter integer SLICES = 2
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    ce,
    input  wire                    we,
    input  wire [$clog2(ROWS)-1:0] row,
    input  wire [      WORD_W-1:0] wdata,
    output wire [      WORD_W-1:0] rdata,
    output reg                     write_q,
    output reg  [$clog2(ROWS)-1:0] row_q,
    output wire [      WORD_W-1:0] word_q
);

  localparam integer RowW = $clog2(ROWS);
  localparam integer SliceW = (WORD_W + SLICES - 1) / SLICES;

  reg [WORD_W-1:0] wdata_q;

  // Register the write data
  always @(posedge clk) begin
    if (ce && we) begin
      wdata_q <= wdata;
    end
  end

  assign word_q = wdata_q;

  // Keep a copy of the write and its row for the lookup bypass
  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= 1'b0;
    end else begin
      write_q <= ce && we;
    end
  end

  (* keep *)
  always @(posedge clk) begin
    if (ce) begin
      row_q <= row;
    end
  end

  // One copy of the controls per slice, so each register drives the pins of one group of
  // macros only. The keep attribute stops synthesis from merging the identical copies.
  genvar slice;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      localparam integer Lsb = slice * SliceW;
      localparam integer Width = (Lsb + SliceW > WORD_W) ? WORD_W - Lsb : SliceW;

      reg            ce_q;
      reg            we_q;
      reg [RowW-1:0] addr_q;

      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ce_q <= 1'b0;
          we_q <= 1'b0;
        end else begin
          ce_q <= ce;
          we_q <= we;
        end
      end

      (* keep *)
      always @(posedge clk) begin
        if (ce) begin
          addr_q <= row;
        end
      end

      mcb_ram_sp #(
          .DEPTH(ROWS),
          .WIDTH(Width)
      ) u_ram (
          .clk  (clk),
          .ce   (ce_q),
          .we   (we_q),
          .addr (addr_q),
          .wdata(wdata_q[Lsb+:Width]),
          .rdata(rdata[Lsb+:Width])
      );
    end
  endgenerate

endmodule
