// Tracker REQ issue path

module mcb_out_tracker_issue #(
    parameter integer NUM_LINKS   = 1,
    parameter integer ENTRIES     = 128,
    parameter integer EW          = $clog2(ENTRIES),
    parameter integer LINE_W      = 42,
    parameter integer DATA_W      = 512,
    parameter integer HDR_W       = 128,
    parameter integer ISSUE_DEPTH = 4
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire [          1:0] cfg_socket_id,
    input wire [NUM_LINKS-1:0] link_down,

    // Entries
    input wire [           ENTRIES-1:0] ent_valid,
    input wire [           ENTRIES-1:0] ent_issue,
    input wire [         ENTRIES*2-1:0] ent_link,
    input wire [ENTRIES*(3+LINE_W)-1:0] ent_fields,

    // Request allocated in this cycle
    input  wire              new_valid,
    input  wire [       2:0] new_opcode,
    input  wire [LINE_W-1:0] new_line,
    input  wire [       1:0] new_link,
    input  wire [    EW-1:0] new_idx,
    output wire              new_queued,

    // Entries leaving an issue queue or loaded into one
    output reg [ENTRIES-1:0] sent_match,
    output reg [ENTRIES-1:0] load_match,

    // WriteBacks with their lines, one queue per link
    input  wire [               NUM_LINKS-1:0] wb_send_valid,
    output wire [               NUM_LINKS-1:0] wb_send_ready,
    input  wire [NUM_LINKS*(HDR_W+DATA_W)-1:0] wb_send_data,

    // REQ on one output per link
    output wire [    NUM_LINKS-1:0] ltx_req_valid,
    input  wire [    NUM_LINKS-1:0] ltx_req_ready,
    output wire [NUM_LINKS*128-1:0] ltx_req_hdr,
    output wire [NUM_LINKS*512-1:0] ltx_req_data
);

  // Shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "mcb_defs.vh"
  `include "mcb_flit.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "mcb_out_tracker_hdr.vh"

  localparam integer TXNID_W = MCB_TXNID_W;
  localparam integer ISSUE_W = 3 + LINE_W + EW;
  localparam integer REQ_W = HDR_W + DATA_W;

  // Link opcode of a die request
  function automatic [4:0] req_lop;
    input [2:0] opcode;
    begin
      case (opcode)
        MCB_DREQ_READ_SHARED: req_lop = MCB_LOP_READ_SHARED;
        MCB_DREQ_READ_UNIQUE: req_lop = MCB_LOP_READ_UNIQUE;
        MCB_DREQ_CLEAN_UNIQUE: req_lop = MCB_LOP_CLEAN_UNIQUE;
        MCB_DREQ_WRITE_BACK: req_lop = MCB_LOP_WRITE_BACK;
        default: req_lop = MCB_LOP_EVICT;
      endcase
    end
  endfunction

  // Issue requests without data, separately for each link, so that a link that is not UP or has
  // no REQ credit holds only its own requests
  wire [NUM_LINKS-1:0] issue_direct;
  wire [NUM_LINKS-1:0] issue_load;
  wire [NUM_LINKS*EW-1:0] issue_load_idx;
  wire [NUM_LINKS-1:0] issue_valid;
  wire [NUM_LINKS-1:0] issue_pop;
  wire [NUM_LINKS-1:0] issue_sent;
  wire [NUM_LINKS*EW-1:0] issue_idx;
  wire [NUM_LINKS*HDR_W-1:0] issue_hdr;

  genvar k;
  generate
    for (k = 0; k < NUM_LINKS; k = k + 1) begin : g_issue
      localparam [1:0] Link = k;

      // Entries of this link that wait for the issue queue
      reg [ENTRIES-1:0] waiting;

      always @* begin : waiting_scan
        integer e;
        for (e = 0; e < ENTRIES; e = e + 1) begin
          waiting[e] = ent_valid[e] && ent_issue[e] && (ent_link[e*2+:2] == Link);
        end
      end

      // Pick a waiting entry in rotating order. An entry completed by a link-down stops waiting
      // without a take, so the held pick is checked again.
      wire               pick_held;
      wire [     EW-1:0] pick_idx;
      wire               pick_live = pick_held && waiting[pick_idx];
      wire [ENTRIES-1:0] pick_sel;
      wire [ LINE_W+2:0] pick_fields;

      /* verilator lint_off PINCONNECTEMPTY */
      // The load outputs are for callers that act in the pick cycle
      mcb_rr_pick #(
          .N      (ENTRIES),
          .INDEX_W(EW),
          .RECHECK(1)
      ) u_pick (
          .clk       (clk),
          .rst_n     (rst_n),
          .request   (waiting),
          .take      (issue_load[k]),
          .load      (),
          .load_index(),
          .pick_valid(pick_held),
          .pick_index(pick_idx)
      );
      /* verilator lint_on PINCONNECTEMPTY */

      mcb_decode #(
          .N      (ENTRIES),
          .INDEX_W(EW)
      ) u_pick_decode (
          .index (pick_idx),
          .onehot(pick_sel)
      );

      mcb_onehot_mux #(
          .N    (ENTRIES),
          .WIDTH(3 + LINE_W)
      ) u_pick_mux (
          .select  (pick_sel),
          .in_data (ent_fields),
          .out_data(pick_fields)
      );

      // Queue a new request at once while no older one of this link waits
      wire room;
      /* verilator lint_off UNUSEDSIGNAL */
      // The level is not needed here
      wire [2:0] queue_count;
      /* verilator lint_on UNUSEDSIGNAL */

      assign issue_direct[k] = new_valid && (new_link == Link) && room && !pick_held;
      assign issue_load[k] = pick_live && room;
      assign issue_load_idx[k*EW+:EW] = pick_idx;

      wire [ISSUE_W-1:0] queue_out;
      wire [2:0] queue_op;
      wire [LINE_W-1:0] queue_line;
      wire [EW-1:0] queue_idx;

      mcb_fifo #(
          .WIDTH(ISSUE_W),
          .DEPTH(ISSUE_DEPTH)
      ) u_issue_q (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(issue_direct[k] || issue_load[k]),
          .in_ready(room),
          .in_data(issue_direct[k] ? {new_opcode, new_line, new_idx} : {pick_fields, pick_idx}),
          .out_valid(issue_valid[k]),
          .out_ready(issue_pop[k]),
          .out_data(queue_out),
          .count(queue_count)
      );

      assign {queue_op, queue_line, queue_idx} = queue_out;
      assign issue_idx[k*EW+:EW] = queue_idx;

      // Mark a request sent only while its link is up. A request popped after its link went
      // DOWN is discarded by the transmitter, and its entry may already have been completed and
      // reused.
      assign issue_sent[k] = issue_pop[k] && !link_down[k];

      assign issue_hdr[k*HDR_W+:HDR_W] = tracker_hdr(
          req_lop(
              queue_op
          ),
          MCB_STATE_I,
          1'b0,
          1'b0,
          cfg_socket_id,
          {
            {(TXNID_W - EW) {1'b0}}, queue_idx
          },
          queue_line
      );
    end
  endgenerate

  assign new_queued = |issue_direct;

  // Merge each link's requests with the WriteBacks for it
  generate
    for (k = 0; k < NUM_LINKS; k = k + 1) begin : g_req_out
      wire [1:0] merge_ready;

      /* verilator lint_off PINCONNECTEMPTY */
      // The source index is not needed once merged
      mcb_rr_merge #(
          .N    (2),
          .WIDTH(HDR_W + DATA_W),
          .SEL_W(1)
      ) u_req_merge (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid({wb_send_valid[k], issue_valid[k]}),
          .in_ready(merge_ready),
          .in_data({wb_send_data[k*REQ_W+:REQ_W], {DATA_W{1'b0}}, issue_hdr[k*HDR_W+:HDR_W]}),
          .out_valid(ltx_req_valid[k]),
          .out_ready(ltx_req_ready[k]),
          .out_data({ltx_req_data[k*DATA_W+:DATA_W], ltx_req_hdr[k*HDR_W+:HDR_W]}),
          .out_source()
      );
      /* verilator lint_on PINCONNECTEMPTY */

      assign issue_pop[k] = merge_ready[0] && issue_valid[k];
      assign wb_send_ready[k] = merge_ready[1];
    end
  endgenerate

  // Match queue traffic to entries
  always @* begin : issue_match
    integer e;
    integer l;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      sent_match[e] = 1'b0;
      load_match[e] = 1'b0;
      for (l = 0; l < NUM_LINKS; l = l + 1) begin
        sent_match[e] = sent_match[e] || (issue_sent[l] && (issue_idx[l*EW+:EW] == e[EW-1:0]));
        load_match[e] = load_match[e] || (issue_load[l] && (issue_load_idx[l*EW+:EW] == e[EW-1:0]));
      end
    end
  end

endmodule
