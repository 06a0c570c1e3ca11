// Outbound tracker, formal harness

module mcb_out_tracker_formal #(
    parameter integer NUM_LINKS    = 3,
    parameter integer ENTRIES      = 4,
    parameter integer RSNP_ENTRIES = 4
) (
    input wire clk,

    // Die request at the REQ input
    input wire        die_valid,
    input wire [ 2:0] die_opcode,
    input wire [47:0] die_addr,
    input wire [ 9:0] die_txnid,
    input wire [ 1:0] die_link,

    // Request offered to the tracker
    input wire        trk_req_valid,
    input wire [ 2:0] trk_req_opcode,
    input wire [47:0] trk_req_addr,
    input wire [ 9:0] trk_req_txnid,
    input wire [ 1:0] trk_req_link,

    // Every other input is left free
    input wire [          1:0] cfg_socket_id,
    input wire [NUM_LINKS-1:0] link_down_set,
    input wire                 trk_rsp_in_valid,
    input wire [          1:0] trk_rsp_in_opcode,
    input wire [          9:0] trk_rsp_in_txnid,
    input wire [          9:0] trk_rsp_in_dbid,
    input wire                 trk_rsp_in_err,
    input wire [          1:0] trk_rsp_in_state,
    input wire                 trk_dat_in_valid,
    input wire [          1:0] trk_dat_in_opcode,
    input wire [          9:0] trk_dat_in_txnid,
    input wire [          9:0] trk_dat_in_dbid,
    input wire                 trk_dat_in_err,
    input wire [          1:0] trk_dat_in_state,
    input wire                 trk_dat_in_dirty,
    input wire [        511:0] trk_dat_in_data,
    input wire                 trk_rsp_out_ready,
    input wire                 trk_dat_out_ready,
    input wire                 trk_snp_out_ready,
    input wire                 lrx_rsp_valid,
    input wire [        127:0] lrx_rsp_hdr,
    input wire [          1:0] lrx_rsp_link,
    input wire                 lrx_dat_valid,
    input wire [        127:0] lrx_dat_hdr,
    input wire [        511:0] lrx_dat_data,
    input wire [          1:0] lrx_dat_link,
    input wire                 lrx_snp_valid,
    input wire [        127:0] lrx_snp_hdr,
    input wire [          1:0] lrx_snp_link,
    input wire                 ltx_req_ready,
    input wire                 ltx_rsp_ready,
    input wire                 ltx_dat_ready
);

  `include "mcb_defs.vh"

  localparam integer LineW = MCB_LINE_ADDR_W;
  localparam integer OffsetW = MCB_LINE_OFFSET_W;

  // Reset for the first cycle only
  reg  started = 1'b0;
  wire rst_n = started;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // Links go down and stay down, as only reset leaves DOWN
  reg [NUM_LINKS-1:0] link_down_q = {NUM_LINKS{1'b0}};

  always @(posedge clk) begin
    if (!started) begin
      link_down_q <= {NUM_LINKS{1'b0}};
    end else begin
      link_down_q <= link_down_q | link_down_set;
    end
  end

  // Record the request between the die input and the tracker. The fabric takes a die request only
  // while the tracker does not hold its line, and only when no other request is between the input
  // and the tracker, as the REQ skid refuses the input while its second register is full.
  reg         pend_valid_q = 1'b0;
  reg  [ 2:0] pend_opcode_q;
  reg  [47:0] pend_addr_q;
  reg  [ 9:0] pend_txnid_q;
  reg  [ 1:0] pend_link_q;
  reg         stall_q = 1'b0;
  wire        trk_req_ready;
  wire        trk_req_in_hold;
  wire        pend_take = trk_req_valid && trk_req_ready;
  wire        die_take = die_valid && !trk_req_in_hold && (!pend_valid_q || pend_take);

  always @(posedge clk) begin
    if (!started) begin
      pend_valid_q <= 1'b0;
    end else if (die_take) begin
      pend_valid_q <= 1'b1;
    end else if (pend_take) begin
      pend_valid_q <= 1'b0;
    end
    if (die_take) begin
      pend_opcode_q <= die_opcode;
      pend_addr_q   <= die_addr;
      pend_txnid_q  <= die_txnid;
      pend_link_q   <= die_link;
    end
    stall_q <= started && trk_req_valid && !trk_req_ready;
  end

  // Offer only the recorded request, decoded to a link of the build, and hold it until taken
  always @* begin
    assume (die_link < NUM_LINKS);
    if (trk_req_valid) begin
      assume (pend_valid_q);
      assume (trk_req_addr[47:OffsetW] == pend_addr_q[47:OffsetW]);
      assume (trk_req_opcode == pend_opcode_q);
      assume (trk_req_txnid == pend_txnid_q);
      assume (trk_req_link == pend_link_q);
    end
    if (stall_q) begin
      assume (trk_req_valid);
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  mcb_out_tracker #(
      .NUM_LINKS   (NUM_LINKS),
      .ENTRIES     (ENTRIES),
      .RSNP_ENTRIES(RSNP_ENTRIES)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_socket_id     (cfg_socket_id),
      .link_down         (link_down_q),
      .trk_req_valid     (trk_req_valid),
      .trk_req_ready     (trk_req_ready),
      .trk_req_opcode    (trk_req_opcode),
      .trk_req_addr      (trk_req_addr),
      .trk_req_txnid     (trk_req_txnid),
      .trk_req_link      (trk_req_link),
      .trk_req_in_addr   (die_addr),
      .trk_req_in_hold   (trk_req_in_hold),
      .trk_rsp_in_valid  (trk_rsp_in_valid),
      .trk_rsp_in_ready  (),
      .trk_rsp_in_opcode (trk_rsp_in_opcode),
      .trk_rsp_in_txnid  (trk_rsp_in_txnid),
      .trk_rsp_in_dbid   (trk_rsp_in_dbid),
      .trk_rsp_in_err    (trk_rsp_in_err),
      .trk_rsp_in_state  (trk_rsp_in_state),
      .trk_dat_in_valid  (trk_dat_in_valid),
      .trk_dat_in_ready  (),
      .trk_dat_in_opcode (trk_dat_in_opcode),
      .trk_dat_in_txnid  (trk_dat_in_txnid),
      .trk_dat_in_dbid   (trk_dat_in_dbid),
      .trk_dat_in_err    (trk_dat_in_err),
      .trk_dat_in_state  (trk_dat_in_state),
      .trk_dat_in_dirty  (trk_dat_in_dirty),
      .trk_dat_in_data   (trk_dat_in_data),
      .trk_rsp_out_valid (),
      .trk_rsp_out_ready (trk_rsp_out_ready),
      .trk_rsp_out_opcode(),
      .trk_rsp_out_txnid (),
      .trk_rsp_out_dbid  (),
      .trk_rsp_out_state (),
      .trk_rsp_out_err   (),
      .trk_dat_out_valid (),
      .trk_dat_out_ready (trk_dat_out_ready),
      .trk_dat_out_opcode(),
      .trk_dat_out_txnid (),
      .trk_dat_out_dbid  (),
      .trk_dat_out_state (),
      .trk_dat_out_dirty (),
      .trk_dat_out_err   (),
      .trk_dat_out_data  (),
      .trk_snp_out_valid (),
      .trk_snp_out_ready (trk_snp_out_ready),
      .trk_snp_out_opcode(),
      .trk_snp_out_addr  (),
      .trk_snp_out_txnid (),
      .lrx_rsp_valid     (lrx_rsp_valid),
      .lrx_rsp_ready     (),
      .lrx_rsp_hdr       (lrx_rsp_hdr),
      .lrx_rsp_link      (lrx_rsp_link),
      .lrx_dat_valid     (lrx_dat_valid),
      .lrx_dat_ready     (),
      .lrx_dat_hdr       (lrx_dat_hdr),
      .lrx_dat_data      (lrx_dat_data),
      .lrx_dat_link      (lrx_dat_link),
      .lrx_snp_valid     (lrx_snp_valid),
      .lrx_snp_ready     (),
      .lrx_snp_hdr       (lrx_snp_hdr),
      .lrx_snp_link      (lrx_snp_link),
      .ltx_req_valid     (),
      .ltx_req_ready     (ltx_req_ready),
      .ltx_req_hdr       (),
      .ltx_req_data      (),
      .ltx_req_link      (),
      .ltx_rsp_valid     (),
      .ltx_rsp_ready     (ltx_rsp_ready),
      .ltx_rsp_hdr       (),
      .ltx_rsp_link      (),
      .ltx_dat_valid     (),
      .ltx_dat_ready     (ltx_dat_ready),
      .ltx_dat_hdr       (),
      .ltx_dat_data      (),
      .ltx_dat_link      (),
      .snp_credit_free   (),
      .err_valid         (),
      .err_kind          (),
      .err_addr          (),
      .err_id            (),
      .err_link          ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Entry table, read by name because the property is about the tracker's own state
  wire [      ENTRIES-1:0] ent_valid = u_dut.ent_valid_q;
  wire [ENTRIES*LineW-1:0] ent_line = u_dut.ent_line_q;
  wire [        LineW-1:0] pend_line = pend_addr_q[47:OffsetW];

  // Find two live entries of one line, and a live entry of the pending line
  reg                      line_twice;
  reg                      pend_tracked;

  always @* begin : scan
    integer i;
    integer j;
    line_twice   = 1'b0;
    pend_tracked = 1'b0;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      pend_tracked = pend_tracked || (ent_valid[i] && (ent_line[i*LineW+:LineW] == pend_line));
      for (j = i + 1; j < ENTRIES; j = j + 1) begin
        line_twice = line_twice || (ent_valid[i] && ent_valid[j] &&
            (ent_line[i*LineW+:LineW] == ent_line[j*LineW+:LineW]));
      end
    end
  end

  // Never two live entries for one line
  a_one_entry_per_line :
  assert property (@(posedge clk) !started || !line_twice);

  // A request between the die input and the tracker has no live entry of its line. This is the
  // invariant that makes the property inductive.
  a_req_line_untracked :
  assert property (@(posedge clk) !started || !pend_valid_q || !pend_tracked);

  // The held free pick is not live, and a taken request gets it
  a_free_pick_fresh :
  assert property (@(posedge clk) !started || !u_dut.free_valid || !ent_valid[u_dut.free_idx]);
  a_alloc_free :
  assert property (@(posedge clk) !started || !u_dut.alloc_fire || !ent_valid[u_dut.free_idx]);

  // Reach a full table, and a second entry for a line after the first retired
  reg [LineW-1:0] first_line_q;
  reg             first_seen_q = 1'b0;
  reg             first_gone_q = 1'b0;

  always @(posedge clk) begin
    if (started && pend_take && !first_seen_q) begin
      first_seen_q <= 1'b1;
      first_line_q <= pend_line;
    end
    if (started && first_seen_q && !(|ent_valid)) begin
      first_gone_q <= 1'b1;
    end
  end

  c_full :
  cover property (@(posedge clk) started && (&ent_valid));
  c_line_again :
  cover property (@(posedge clk) started && first_gone_q && pend_take &&
      (pend_line == first_line_q));

endmodule
