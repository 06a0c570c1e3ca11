// Two-entry skid buffer

module mcb_skid #(
    parameter integer WIDTH = 32
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    input  wire             in_hold,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data,
    output wire [WIDTH-1:0] out_next_data
);

  reg              out_valid_q;
  reg  [WIDTH-1:0] out_data_q;
  reg              skid_valid_q;
  reg  [WIDTH-1:0] skid_data_q;
  reg              in_ready_q;

  // A hold refuses the input for one cycle without touching the registered ready
  wire             push = in_valid && in_ready_q && !in_hold;
  wire             out_free = !out_valid_q || out_ready;

  // Next occupancy
  reg              out_valid_next;
  reg              skid_valid_next;

  always @* begin
    out_valid_next  = out_valid_q;
    skid_valid_next = skid_valid_q;
    if (out_free) begin
      out_valid_next  = skid_valid_q || push;
      skid_valid_next = 1'b0;
    end else if (push) begin
      skid_valid_next = 1'b1;
    end
  end

  // Control state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
      in_ready_q   <= 1'b0;
    end else begin
      out_valid_q  <= out_valid_next;
      skid_valid_q <= skid_valid_next;
      in_ready_q   <= !skid_valid_next;
    end
  end

  // Data registers
  always @(posedge clk) begin
    if (out_free) begin
      if (skid_valid_q) begin
        out_data_q <= skid_data_q;
      end else if (push) begin
        out_data_q <= in_data;
      end
    end else if (push) begin
      skid_data_q <= in_data;
    end
  end

  assign in_ready = in_ready_q && !in_hold;
  assign out_valid = out_valid_q;
  assign out_data = out_data_q;

  // Output data after this edge, for a consumer that registers a look-up of it
  assign out_next_data = !out_free ? out_data_q : skid_valid_q ? skid_data_q : in_data;

endmodule
