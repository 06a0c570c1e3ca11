// Synchronous FIFO

module mcb_fifo #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 16
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   in_valid,
    output wire                   in_ready,
    input  wire [      WIDTH-1:0] in_data,
    output wire                   out_valid,
    input  wire                   out_ready,
    output wire [      WIDTH-1:0] out_data,
    output wire [$clog2(DEPTH):0] count
);

  localparam integer CountW = $clog2(DEPTH) + 1;
  localparam integer FlopLimit = 4096;

  // Below eight entries a RAM buys nothing, as its own buffers hold eight entries.
  localparam integer UseRam = (DEPTH * WIDTH > FlopLimit && DEPTH >= 8) ? 1 : 0;

  reg [CountW-1:0] count_q;
  reg in_ready_q;
  reg out_valid_q;

  wire out_valid_next;
  wire push = in_valid && in_ready_q;
  wire pop = out_valid_q && out_ready;
  wire [CountW-1:0] count_next = count_q + {{(CountW - 1) {1'b0}}, push} -
      {{(CountW - 1) {1'b0}}, pop};

  // Occupancy and handshake flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q     <= {CountW{1'b0}};
      in_ready_q  <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      count_q    <= count_next;
      in_ready_q <= (count_next != DEPTH[CountW-1:0]);
      out_valid_q <= out_valid_next;
    end
  end

  assign in_ready  = in_ready_q;
  assign out_valid = out_valid_q;
  assign count     = count_q;

  generate
    if (UseRam == 0) begin : g_flops

      localparam integer PtrW = $clog2(DEPTH);
      localparam integer Last = DEPTH - 1;
      localparam [PtrW-1:0] LastEntry = Last[PtrW-1:0];

      reg [PtrW-1:0] wr_ptr_q;
      reg [DEPTH-1:0] rd_sel_q;
      reg [DEPTH*WIDTH-1:0] store_q;
      wire [DEPTH-1:0] store_write;

      // Write pointer and one-hot read select
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wr_ptr_q <= {PtrW{1'b0}};
          rd_sel_q <= {{(DEPTH - 1) {1'b0}}, 1'b1};
        end else begin
          if (push) begin
            wr_ptr_q <= (wr_ptr_q == LastEntry) ? {PtrW{1'b0}} : wr_ptr_q + 1'b1;
          end
          if (pop) begin
            rd_sel_q <= {rd_sel_q[DEPTH-2:0], rd_sel_q[DEPTH-1]};
          end
        end
      end

      // Storage, one write enable per entry
      genvar e;
      for (e = 0; e < DEPTH; e = e + 1) begin : g_entry
        localparam [PtrW-1:0] Index = e;

        assign store_write[e] = push && (wr_ptr_q == Index);

        always @(posedge clk) begin
          if (store_write[e]) begin
            store_q[e*WIDTH+:WIDTH] <= in_data;
          end
        end
      end

      mcb_onehot_mux #(
          .N    (DEPTH),
          .WIDTH(WIDTH)
      ) u_read_mux (
          .select  (rd_sel_q),
          .in_data (store_q),
          .out_data(out_data)
      );

      assign out_valid_next = (count_next != {CountW{1'b0}});

    end else begin : g_ram

      // Pairs of entries share one RAM row, so a write and a read each take every other cycle of
      // the single port. Entries queue in a three-entry write buffer and a five-entry output queue,
      // and pass straight to the output queue while the RAM is empty. Latency is therefore one cycle
      // when the RAM is empty and a few cycles more once entries go through it.
      localparam integer Rows = DEPTH / 2;
      localparam integer RowW = $clog2(Rows);
      localparam integer OutDepth = 5;
      localparam integer OutPtrW = 3;

      reg read_slot_q;
      reg [1:0] write_count_q;
      reg [3*WIDTH-1:0] write_buf_q;
      reg [RowW-1:0] ram_wr_row_q;
      reg [RowW-1:0] ram_rd_row_q;
      reg [RowW:0] ram_rows_q;
      reg read_pending_q;
      reg [OutDepth*WIDTH-1:0] out_buf_q;
      reg [OutPtrW-1:0] out_head_q;
      reg [OutPtrW-1:0] out_tail_q;
      reg [OutPtrW-1:0] out_count_q;

      wire [2*WIDTH-1:0] ram_rdata;

      // Port use and routing
      wire ram_idle = (ram_rows_q == {(RowW + 1) {1'b0}}) && !read_pending_q;
      wire out_room = (out_count_q < OutDepth[OutPtrW-1:0]);
      wire ram_write = !read_slot_q && (write_count_q >= 2'd2);
      wire ram_read = read_slot_q && (ram_rows_q != {(RowW + 1) {1'b0}}) &&
          (out_count_q <= OutDepth[OutPtrW-1:0] - 3'd2);
      wire buf_to_out = ram_idle && !ram_write && (write_count_q != 2'd0) && out_room;
      wire in_to_out = push && ram_idle && (write_count_q == 2'd0) && out_room;
      wire in_to_buf = push && !in_to_out;

      // Write buffer shift
      wire [1:0] write_drain = ram_write ? 2'd2 : {1'b0, buf_to_out};
      wire [1:0] write_kept = write_count_q - write_drain;
      reg [3*WIDTH-1:0] write_buf_next;

      always @* begin
        case (write_drain)
          2'd1: write_buf_next = {{WIDTH{1'b0}}, write_buf_q[3*WIDTH-1:WIDTH]};
          2'd2: write_buf_next = {{(2 * WIDTH) {1'b0}}, write_buf_q[3*WIDTH-1:2*WIDTH]};
          default: write_buf_next = write_buf_q;
        endcase
        if (in_to_buf) begin
          write_buf_next[write_kept*WIDTH+:WIDTH] = in_data;
        end
      end

      // Output queue writes
      wire [1:0] out_writes = read_pending_q ? 2'd2 : {1'b0, buf_to_out || in_to_out};
      wire [WIDTH-1:0] out_first = read_pending_q ? ram_rdata[WIDTH-1:0] :
          buf_to_out ? write_buf_q[WIDTH-1:0] : in_data;
      wire [WIDTH-1:0] out_second = ram_rdata[2*WIDTH-1:WIDTH];
      wire [OutPtrW-1:0] out_tail_second = out_ptr_next(out_tail_q);
      wire [OutPtrW-1:0] out_count_next = out_count_q + {1'b0, out_writes} -
          {{(OutPtrW - 1) {1'b0}}, pop};

      assign out_valid_next = (out_count_next != {OutPtrW{1'b0}});

      function [OutPtrW-1:0] out_ptr_next;
        input [OutPtrW-1:0] ptr;
        begin
          out_ptr_next = (ptr == OutDepth[OutPtrW-1:0] - 3'd1) ? {OutPtrW{1'b0}} : ptr + 3'd1;
        end
      endfunction

      // Control state
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          read_slot_q    <= 1'b0;
          write_count_q  <= 2'd0;
          ram_wr_row_q   <= {RowW{1'b0}};
          ram_rd_row_q   <= {RowW{1'b0}};
          ram_rows_q     <= {(RowW + 1) {1'b0}};
          read_pending_q <= 1'b0;
          out_head_q     <= {OutPtrW{1'b0}};
          out_tail_q     <= {OutPtrW{1'b0}};
          out_count_q    <= {OutPtrW{1'b0}};
        end else begin
          read_slot_q    <= !read_slot_q;
          write_count_q  <= write_kept + {1'b0, in_to_buf};
          read_pending_q <= ram_read;
          out_count_q    <= out_count_next;
          if (ram_write) begin
            ram_wr_row_q <= ram_wr_row_q + 1'b1;
          end
          if (ram_read) begin
            ram_rd_row_q <= ram_rd_row_q + 1'b1;
          end
          if (ram_write && !ram_read) begin
            ram_rows_q <= ram_rows_q + 1'b1;
          end else if (ram_read && !ram_write) begin
            ram_rows_q <= ram_rows_q - 1'b1;
          end
          if (pop) begin
            out_head_q <= out_ptr_next(out_head_q);
          end
          if (out_writes == 2'd2) begin
            out_tail_q <= out_ptr_next(out_tail_second);
          end else if (out_writes == 2'd1) begin
            out_tail_q <= out_tail_second;
          end
        end
      end

      // Buffer data
      always @(posedge clk) begin
        write_buf_q <= write_buf_next;
        if (out_writes != 2'd0) begin
          out_buf_q[out_tail_q*WIDTH+:WIDTH] <= out_first;
        end
        if (out_writes == 2'd2) begin
          out_buf_q[out_tail_second*WIDTH+:WIDTH] <= out_second;
        end
      end

      mcb_ram_sp #(
          .DEPTH(Rows),
          .WIDTH(2 * WIDTH)
      ) u_ram (
          .clk  (clk),
          .ce   (ram_write || ram_read),
          .we   (ram_write),
          .addr (ram_write ? ram_wr_row_q : ram_rd_row_q),
          .wdata(write_buf_q[2*WIDTH-1:0]),
          .rdata(ram_rdata)
      );

      assign out_data = out_buf_q[out_head_q*WIDTH+:WIDTH];

    end
  endgenerate

endmodule
