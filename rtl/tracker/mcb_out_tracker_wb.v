// Tracker WriteBack path and line buffer

module mcb_out_tracker_wb #(
    parameter integer NUM_LINKS  = 1,
    parameter integer ENTRIES    = 128,
    parameter integer EW         = $clog2(ENTRIES),
    parameter integer LINE_W     = 42,
    parameter integer DATA_W     = 512,
    parameter integer HDR_W      = 128,
    parameter integer SEND_DEPTH = 2
) (
    input wire       clk,
    input wire       rst_n,
    input wire [1:0] cfg_socket_id,

    // Entries
    input wire [       ENTRIES-1:0] ent_ready,
    input wire [ENTRIES*LINE_W-1:0] ent_line,
    input wire [     ENTRIES*2-1:0] ent_link,

    // WriteData beats
    input wire               wd_fire,
    input wire               wd_open,
    input wire [     EW-1:0] wd_idx,
    input wire [ENTRIES-1:0] wd_match,
    input wire [ DATA_W-1:0] wd_data,

    // Line buffer reads for snoop answers
    input  wire              lb_rd_req,
    input  wire [    EW-1:0] lb_rd_idx,
    output wire              lb_rd_grant,
    output wire [DATA_W-1:0] lb_rd_data,

    // Entries whose WriteBack leaves for the link
    output wire          sent_valid,
    output wire [EW-1:0] sent_idx,

    // WriteBacks with their lines, one queue per link
    output wire [               NUM_LINKS-1:0] send_valid,
    input  wire [               NUM_LINKS-1:0] send_ready,
    output wire [NUM_LINKS*(HDR_W+DATA_W)-1:0] send_data
);

  // Shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "mcb_defs.vh"
  `include "mcb_flit.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "mcb_out_tracker_hdr.vh"

  localparam integer SEND_W = HDR_W + DATA_W;
  localparam integer COUNT_W = $clog2(SEND_DEPTH) + 1;

  // WriteBack header with its link
  function automatic [HDR_W+1:0] wb_hdr;
    input [1:0] link;
    input [1:0] src;
    input [EW-1:0] idx;
    input [LINE_W-1:0] line;
    begin
      wb_hdr = {
        link,
        tracker_hdr(
            MCB_LOP_WRITE_BACK,
            MCB_STATE_I,
            1'b0,
            1'b0,
            src,
            {
              {(MCB_TXNID_W - EW) {1'b0}}, idx
            },
            line
        )
      };
    end
  endfunction

  // Send queues. Each link has its own, so a link without REQ credit holds only its own
  // WriteBacks.
  wire                 send_in_valid;
  wire [          1:0] send_in_link;
  wire [   SEND_W-1:0] send_in_data;
  wire [NUM_LINKS-1:0] send_in_ready;
  wire [NUM_LINKS-1:0] rd_room;
  reg                  rd_pend_q;
  reg  [    HDR_W+1:0] rd_hdr_q;

  genvar k;
  generate
    for (k = 0; k < NUM_LINKS; k = k + 1) begin : g_send
      localparam [1:0] Link = k;
      wire [COUNT_W-1:0] count;

      mcb_fifo #(
          .WIDTH(SEND_W),
          .DEPTH(SEND_DEPTH)
      ) u_send_q (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (send_in_valid && (send_in_link == Link)),
          .in_ready (send_in_ready[k]),
          .in_data  (send_in_data),
          .out_valid(send_valid[k]),
          .out_ready(send_ready[k]),
          .out_data (send_data[k*SEND_W+:SEND_W]),
          .count    (count)
      );

      // Count the read in flight to this queue
      wire rd_here = rd_pend_q && (rd_hdr_q[HDR_W+:2] == Link);
      assign rd_room[k] = ({1'b0, count} + {{COUNT_W{1'b0}}, rd_here}) < SEND_DEPTH[COUNT_W:0];
    end
  endgenerate

  // Room of each entry's queue, for the buffer reads and for a beat sent straight on
  reg [ENTRIES-1:0] ent_rd_room;
  reg [ENTRIES-1:0] ent_in_room;

  always @* begin : entry_room
    integer e;
    integer l;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      ent_rd_room[e] = 1'b0;
      ent_in_room[e] = 1'b0;
      for (l = 0; l < NUM_LINKS; l = l + 1) begin
        ent_rd_room[e] = ent_rd_room[e] || (rd_room[l] && (ent_link[e*2+:2] == l[1:0]));
        ent_in_room[e] = ent_in_room[e] || (send_in_ready[l] && (ent_link[e*2+:2] == l[1:0]));
      end
    end
  end

  // WriteBacks waiting for a buffer read, left out while their queue is full. Entries can finish
  // without a send when their link goes down, and a queue can fill, so the held pick is checked
  // again.
  wire [ENTRIES-1:0] rd_request = ent_ready & ent_rd_room;
  wire               pick_held;
  wire [     EW-1:0] pick_idx;
  wire               pick_valid = pick_held && rd_request[pick_idx];
  wire               rd_grant;

  /* verilator lint_off PINCONNECTEMPTY */
  // The load outputs are for callers that act in the pick cycle
  mcb_rr_pick #(
      .N      (ENTRIES),
      .INDEX_W(EW),
      .RECHECK(1)
  ) u_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (rd_request),
      .take      (rd_grant),
      .load      (),
      .load_index(),
      .pick_valid(pick_held),
      .pick_index(pick_idx)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A WriteData beat goes straight to its send queue when its link is open, the queue has room
  // and no read lands
  wire cut = wd_fire && wd_open && |(wd_match & ent_in_room) && !rd_pend_q;

  // Share the port, writes first and reads in turn. A read needs room in its queue a cycle on.
  reg  rd_turn_q;
  wire rd_req = pick_valid;
  assign rd_grant    = !wd_fire && rd_req && (!lb_rd_req || !rd_turn_q);
  assign lb_rd_grant = !wd_fire && lb_rd_req && !rd_grant;

  wire [DATA_W-1:0] ram_rdata;
  wire [    EW-1:0] ram_addr = wd_fire ? wd_idx : rd_grant ? pick_idx : lb_rd_idx;

  mcb_ram_sp #(
      .DEPTH(ENTRIES),
      .WIDTH(DATA_W)
  ) u_line_ram (
      .clk  (clk),
      .ce   (wd_fire || rd_grant || lb_rd_grant),
      .we   (wd_fire),
      .addr (ram_addr),
      .wdata(wd_data),
      .rdata(ram_rdata)
  );

  assign lb_rd_data = ram_rdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_turn_q <= 1'b0;
      rd_pend_q <= 1'b0;
    end else begin
      if (rd_grant) begin
        rd_turn_q <= 1'b1;
      end else if (lb_rd_grant) begin
        rd_turn_q <= 1'b0;
      end
      rd_pend_q <= rd_grant;
    end
  end

  // A beat and a read never share a cycle, so one field select serves both
  wire [ENTRIES-1:0] pick_sel;
  reg [ENTRIES-1:0] port_sel;
  reg [ENTRIES*(LINE_W+2)-1:0] port_view;
  wire [LINE_W+1:0] port_fields;

  mcb_decode #(
      .N      (ENTRIES),
      .INDEX_W(EW)
  ) u_pick_decode (
      .index (pick_idx),
      .onehot(pick_sel)
  );

  always @* begin : port_select
    integer e;
    port_sel = wd_fire ? wd_match : pick_sel;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      port_view[e*(LINE_W+2)+:LINE_W+2] = {ent_link[e*2+:2], ent_line[e*LINE_W+:LINE_W]};
    end
  end

  mcb_onehot_mux #(
      .N    (ENTRIES),
      .WIDTH(LINE_W + 2)
  ) u_port_mux (
      .select  (port_sel),
      .in_data (port_view),
      .out_data(port_fields)
  );

  wire [HDR_W+1:0] port_hdr = wb_hdr(
      port_fields[LINE_W+:2], cfg_socket_id, ram_addr, port_fields[LINE_W-1:0]
  );

  always @(posedge clk) begin
    if (rd_grant) begin
      rd_hdr_q <= port_hdr;
    end
  end

  // Fill the send queue from the read or the beat

  assign send_in_valid = rd_pend_q || cut;
  assign send_in_link = rd_pend_q ? rd_hdr_q[HDR_W+:2] : port_hdr[HDR_W+:2];
  assign send_in_data = rd_pend_q ? {ram_rdata, rd_hdr_q[HDR_W-1:0]} :
      {wd_data, port_hdr[HDR_W-1:0]};

  assign sent_valid = cut || rd_grant;
  assign sent_idx = cut ? wd_idx : pick_idx;

endmodule
