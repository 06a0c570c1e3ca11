// Single-port RAM contract

module mcb_ram_sp #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     ce,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  localparam integer AddrW = $clog2(DEPTH);

  // Show the address only on an access and the write data only on a write, as a RAM ignores them
  // otherwise. The enables go on the bus inverted, so the compared bits are nets of their own and
  // the proof does not cut the data masks at them.
  wire write = ce && we;
  wire [AddrW+WIDTH+1:0] core_bus = {
    ~ce, ~write, ce ? addr : {AddrW{1'b0}}, write ? wdata : {WIDTH{1'b0}}
  };

  mcb_ram_core #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_core (
      .clk  (clk),
      .bus  (core_bus),
      .rdata(rdata)
  );

endmodule

(* blackbox *)
module mcb_ram_core #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 32
) (
    input  wire                             clk,
    input  wire [$clog2(DEPTH)+WIDTH+1:0] bus,
    output wire [              WIDTH-1:0] rdata
);
endmodule
