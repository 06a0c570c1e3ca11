// Inbound proxy output stages

module mcb_in_proxy_issue #(
    parameter integer PRESENCE_W = 1,
    parameter integer ENTRIES = 128
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire [                   1:0] cfg_socket_id,
    input  wire [        PRESENCE_W-1:0] link_down,
    // Entry fields
    input  wire [        ENTRIES*42-1:0] ent_line,
    input  wire [        ENTRIES*42-1:0] ent_victim_line,
    input  wire [         ENTRIES*2-1:0] ent_link,
    input  wire [         ENTRIES*3-1:0] ent_op,
    input  wire [        ENTRIES*10-1:0] ent_txnid,
    input  wire [        ENTRIES*10-1:0] ent_dbid,
    input  wire [         ENTRIES*2-1:0] ent_state,
    input  wire [         ENTRIES*2-1:0] ent_fop,
    input  wire [ENTRIES*PRESENCE_W-1:0] ent_victim_pres,
    input  wire [           ENTRIES-1:0] ent_wb,
    input  wire [           ENTRIES-1:0] ent_taken,
    input  wire [           ENTRIES-1:0] ent_checked,
    // Remote phases (4S) and the grant of a read
    input  wire [           ENTRIES-1:0] ent_read,
    input  wire [        ENTRIES*10-1:0] ent_grant_dbid,
    input  wire [           ENTRIES-1:0] ent_remote,
    input  wire [         ENTRIES*2-1:0] ent_remote_kind,
    input  wire [ENTRIES*PRESENCE_W-1:0] ent_remote_targets,
    input  wire [         ENTRIES*2-1:0] ent_remote_fwd_socket,
    input  wire [ENTRIES*PRESENCE_W-1:0] ent_remote_clear,
    // Offer guards for a WriteBack: a snoop lookup of its line in flight, a victim answer
    output wire [                  41:0] offer_line,
    input  wire                          offer_lookup_hit,
    input  wire                          victim_answer,
    // Work waiting per entry
    input  wire [         2*ENTRIES-1:0] req_request,
    input  wire [           ENTRIES-1:0] flt_request,
    input  wire [           ENTRIES-1:0] se_request,
    input  wire [           ENTRIES-1:0] rsp_request,
    input  wire [           ENTRIES-1:0] ack_request,
    // Filter lookup of a read accepted in this cycle (4S)
    input  wire                          lookup_valid,
    input  wire [   $clog2(ENTRIES)-1:0] lookup_index,
    input  wire [                  41:0] lookup_line,
    output wire                          lookup_take,
    // Read presented straight from the activation stage
    input  wire                          direct_valid,
    input  wire [   $clog2(ENTRIES)-1:0] direct_index,
    input  wire [                  41:0] direct_line,
    input  wire [                   2:0] direct_op,
    // Work taken
    output wire                          req_load,
    output wire [     $clog2(ENTRIES):0] req_load_index,
    output wire                          req_fire_wd,
    output wire [     $clog2(ENTRIES):0] req_fire_index,
    output wire                          req_offer,
    output wire [   $clog2(ENTRIES)-1:0] req_offer_index,
    output wire                          req_recheck,
    output wire [   $clog2(ENTRIES)-1:0] req_pick_entry,
    output wire                          offer_clear,
    output wire                          flt_load,
    output wire [   $clog2(ENTRIES)-1:0] flt_load_index,
    output wire                          se_load,
    output wire [   $clog2(ENTRIES)-1:0] se_load_index,
    output wire                          rsp_take,
    output wire [   $clog2(ENTRIES)-1:0] rsp_take_index,
    output wire                          ack_load,
    output wire [   $clog2(ENTRIES)-1:0] ack_load_index,
    // Outputs
    input  wire                          die_req_out_taken,
    output reg                           prx_req_out_valid,
    input  wire                          prx_req_out_ready,
    output reg  [                   2:0] prx_req_out_opcode,
    output reg  [                  47:0] prx_req_out_addr,
    output reg  [                   9:0] prx_req_out_txnid,
    output reg                           prx_rsp_out_valid,
    input  wire                          prx_rsp_out_ready,
    output wire [                   1:0] prx_rsp_out_opcode,
    output reg  [                   9:0] prx_rsp_out_txnid,
    output wire [                   9:0] prx_rsp_out_dbid,
    output wire [                   1:0] prx_rsp_out_state,
    output wire                          prx_rsp_out_err,
    output reg  [                   6:0] prx_rsp_out_entry,
    output reg                           flt_req_valid,
    input  wire                          flt_req_ready,
    output reg  [                   1:0] flt_req_op,
    output reg  [                  47:0] flt_req_addr,
    output reg  [                   7:0] flt_req_tag,
    output reg  [        PRESENCE_W-1:0] flt_req_set_mask,
    output reg  [        PRESENCE_W-1:0] flt_req_clear_mask,
    output reg                           flt_req_u_write,
    output reg                           flt_req_u_value,
    output reg                           se_req_valid,
    input  wire                          se_req_ready,
    output reg  [                   1:0] se_req_kind,
    output reg  [                  47:0] se_req_addr,
    output reg  [        PRESENCE_W-1:0] se_req_targets,
    output reg  [                   1:0] se_req_fwd_link,
    output reg  [                   9:0] se_req_fwd_txnid,
    output reg  [                   6:0] se_req_entry,
    output reg                           ltx_rsp_valid,
    input  wire                          ltx_rsp_ready,
    output reg  [                 127:0] ltx_rsp_hdr,
    output reg  [                   1:0] ltx_rsp_link
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mcb_defs.vh"
  `include "mcb_flit.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer IndexW = $clog2(ENTRIES);
  localparam integer LineW = MCB_LINE_ADDR_W;

  localparam [1:0] FltAlloc = 2'd0;
  localparam [1:0] FltUpdate = 2'd1;
  localparam [1:0] FltRelease = 2'd2;
  localparam [1:0] SeBackInv = 2'd0;
  localparam integer AllocFlight = 2;

  // Entry fields by index
  wire [     LineW-1:0] line_of         [0:ENTRIES-1];
  wire [     LineW-1:0] victim_line_of  [0:ENTRIES-1];
  wire [           1:0] link_of         [0:ENTRIES-1];
  wire [           2:0] op_of           [0:ENTRIES-1];
  wire [           9:0] txnid_of        [0:ENTRIES-1];
  wire [           9:0] dbid_of         [0:ENTRIES-1];
  wire [           1:0] state_of        [0:ENTRIES-1];
  wire [           1:0] fop_of          [0:ENTRIES-1];
  wire [PRESENCE_W-1:0] victim_pres_of  [0:ENTRIES-1];
  wire [           1:0] fwd_link_of     [0:ENTRIES-1];
  wire                  fwd_down_of     [0:ENTRIES-1];

  // Picks
  wire                  req_valid;
  wire [      IndexW:0] req_index;
  wire                  req_advance;
  wire                  req_out_free;
  wire                  req_entry_wb;
  wire                  req_drop;
  wire                  wb_ready;
  wire                  wb_offer;
  wire                  alloc_issue;
  reg  [AllocFlight-1:0] alloc_flight_q;
  reg  [           1:0] skid_count_q;
  wire                  req_path_empty;
  wire                  alloc_near;
  wire                  flt_hold;
  reg                   req_out_wd_q;
  reg  [      IndexW:0] req_out_index_q;
  wire                  flt_valid;
  wire [    IndexW-1:0] flt_index;
  wire                  flt_advance;
  wire                  se_valid;
  wire [    IndexW-1:0] se_index;
  wire                  se_advance;
  wire                  rsp_valid;
  wire [    IndexW-1:0] rsp_index;
  wire                  rsp_advance;
  wire                  ack_valid;
  wire [    IndexW-1:0] ack_index;
  wire                  ack_advance;

  // Entry numbers widened to their port fields, of which the upper bits are zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           9:0] flt_tag_wide;
  wire [           9:0] se_entry_wide;
  wire [           9:0] ack_entry_wide;
  wire [           9:0] offer_tag_wide;
  wire [           9:0] lookup_tag_wide;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar g;

  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : g_fields
      assign line_of[g]        = ent_line[LineW*g+:LineW];
      assign victim_line_of[g] = ent_victim_line[LineW*g+:LineW];
      assign link_of[g]        = ent_link[2*g+:2];
      assign op_of[g]          = ent_op[3*g+:3];
      assign txnid_of[g]       = ent_txnid[10*g+:10];
      assign dbid_of[g]        = ent_dbid[10*g+:10];
      assign state_of[g]       = ent_state[2*g+:2];
      assign fop_of[g]         = ent_fop[2*g+:2];
      assign victim_pres_of[g] = ent_victim_pres[PRESENCE_W*g+:PRESENCE_W];
      assign fwd_link_of[g]    = (ent_remote_fwd_socket[2*g+:2] < cfg_socket_id) ?
          ent_remote_fwd_socket[2*g+:2] : (ent_remote_fwd_socket[2*g+:2] - 2'd1);
      assign fwd_down_of[g]    = |(link_down & link_bit(fwd_link_of[g]));
    end
  endgenerate

  assign req_out_free = !prx_req_out_valid || prx_req_out_ready;
  assign req_fire_wd = prx_req_out_valid && prx_req_out_ready && req_out_wd_q;
  assign req_fire_index = req_out_index_q;

  // Requests to the local home
  mcb_rr_pick #(
      .N(2 * ENTRIES)
  ) u_req_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (req_request),
      .take      (req_valid && (req_advance || req_drop)),
      .load      (req_load),
      .load_index(req_load_index),
      .pick_valid(req_valid),
      .pick_index(req_index)
  );

  // A WriteBack leaves only into an empty path to die_req_out, so it is offered there two cycles
  // later and cannot wait behind a stalled request while it counts as presented. It also waits
  // out the snoop lookups of its line that could still take it (three cycles from lookup to
  // take) and the ALLOCs that could still name its line as a victim (answers three cycles after
  // issue). Its presence clear goes to the filter in the same cycle, ahead of any later ALLOC.
  assign req_entry_wb = !req_index[IndexW] && ent_wb[req_index[IndexW-1:0]];
  assign req_drop = req_valid && req_entry_wb &&
      (ent_taken[req_index[IndexW-1:0]] || !ent_checked[req_index[IndexW-1:0]]);
  assign req_recheck = req_valid && req_entry_wb && !ent_taken[req_index[IndexW-1:0]] &&
      !ent_checked[req_index[IndexW-1:0]];
  assign req_pick_entry = req_index[IndexW-1:0];
  assign offer_line = line_of[req_index[IndexW-1:0]];
  assign alloc_issue = flt_req_valid && flt_req_ready && (flt_req_op == FltAlloc);
  assign alloc_near = alloc_issue || (alloc_flight_q != {AllocFlight{1'b0}});
  assign req_path_empty = !prx_req_out_valid &&
      ((skid_count_q == 2'd0) || ((skid_count_q == 2'd1) && die_req_out_taken));
  assign wb_ready = req_valid && req_entry_wb && !req_drop && req_path_empty && !direct_valid &&
      !offer_lookup_hit && !victim_answer;
  assign wb_offer = wb_ready && !alloc_near && flt_advance;
  assign flt_hold = wb_ready;
  assign offer_clear = wb_offer;

  assign req_advance = req_out_free && !direct_valid && !req_drop && (!req_entry_wb || wb_offer);
  assign req_offer = (direct_valid && req_out_free) || (req_valid && req_advance && !req_index[IndexW]);
  assign req_offer_index = direct_valid ? direct_index : req_index[IndexW-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_flight_q <= {AllocFlight{1'b0}};
      skid_count_q   <= 2'd0;
    end else begin
      // Hold the count while the filter's input slot is full, because an allocation kept
      // there has not read its set yet
      if (flt_req_ready) begin
        alloc_flight_q <= {alloc_flight_q[AllocFlight-2:0], alloc_issue};
      end
      skid_count_q   <= skid_count_q + {1'b0, prx_req_out_valid && prx_req_out_ready} -
          {1'b0, die_req_out_taken};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prx_req_out_valid  <= 1'b0;
      prx_req_out_opcode <= 3'd0;
      prx_req_out_addr   <= 48'd0;
      prx_req_out_txnid  <= 10'd0;
      req_out_wd_q       <= 1'b0;
      req_out_index_q    <= {(IndexW + 1) {1'b0}};
    end else if (req_out_free) begin
      prx_req_out_valid <= direct_valid || (req_valid && req_advance);
      if (direct_valid) begin
        prx_req_out_opcode <= (direct_op == MCB_LOP_READ_SHARED[2:0]) ? MCB_DREQ_READ_SHARED :
            MCB_DREQ_READ_UNIQUE;
        prx_req_out_addr <= {direct_line, 6'd0};
        prx_req_out_txnid <= entry_txnid(1'b0, direct_index);
        req_out_wd_q <= 1'b0;
        req_out_index_q <= {1'b0, direct_index};
      end else if (req_valid && req_advance) begin
        req_out_index_q   <= req_index;
        prx_req_out_txnid <= entry_txnid(req_index[IndexW], req_index[IndexW-1:0]);
        if (req_index[IndexW]) begin
          prx_req_out_opcode <= MCB_DREQ_WRITE_BACK;
          prx_req_out_addr <= {victim_line_of[req_index[IndexW-1:0]], 6'd0};
          req_out_wd_q <= 1'b1;
        end else begin
          prx_req_out_addr <= {line_of[req_index[IndexW-1:0]], 6'd0};
          req_out_wd_q <= ent_wb[req_index[IndexW-1:0]];
          if (ent_wb[req_index[IndexW-1:0]]) begin
            prx_req_out_opcode <= MCB_DREQ_WRITE_BACK;
          end else if (op_of[req_index[IndexW-1:0]] == MCB_LOP_READ_SHARED[2:0]) begin
            prx_req_out_opcode <= MCB_DREQ_READ_SHARED;
          end else begin
            prx_req_out_opcode <= MCB_DREQ_READ_UNIQUE;
          end
        end
      end
    end
  end

  // Filter requests
  mcb_rr_pick #(
      .N(ENTRIES)
  ) u_flt_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (flt_request),
      .take      (flt_valid && flt_advance && !flt_hold),
      .load      (flt_load),
      .load_index(flt_load_index),
      .pick_valid(flt_valid),
      .pick_index(flt_index)
  );

  assign flt_advance = !flt_req_valid || flt_req_ready;

  // Load a lookup only into a cycle that no other filter request wants, so it never delays one
  assign lookup_take = lookup_valid && flt_advance && !wb_ready && !flt_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flt_req_valid      <= 1'b0;
      flt_req_op         <= 2'd0;
      flt_req_addr       <= 48'd0;
      flt_req_tag        <= 8'd0;
      flt_req_set_mask   <= {PRESENCE_W{1'b0}};
      flt_req_clear_mask <= {PRESENCE_W{1'b0}};
      flt_req_u_write    <= 1'b0;
      flt_req_u_value    <= 1'b0;
    end else if (wb_offer) begin
      flt_req_valid      <= 1'b1;
      flt_req_op         <= FltUpdate;
      flt_req_addr       <= {line_of[req_index[IndexW-1:0]], 6'd0};
      flt_req_tag        <= offer_tag_wide[7:0];
      flt_req_set_mask   <= {PRESENCE_W{1'b0}};
      flt_req_clear_mask <= link_bit(link_of[req_index[IndexW-1:0]]);
      flt_req_u_write    <= 1'b0;
      flt_req_u_value    <= 1'b0;
    end else if (lookup_take) begin
      flt_req_valid      <= 1'b1;
      flt_req_op         <= FltUpdate;
      flt_req_addr       <= {lookup_line, 6'd0};
      flt_req_tag        <= lookup_tag_wide[7:0];
      flt_req_set_mask   <= {PRESENCE_W{1'b0}};
      flt_req_clear_mask <= {PRESENCE_W{1'b0}};
      flt_req_u_write    <= 1'b0;
      flt_req_u_value    <= 1'b0;
    end else if (flt_advance) begin
      flt_req_valid <= flt_valid && !flt_hold;
      if (flt_valid && !flt_hold) begin
        flt_req_op <= fop_of[flt_index];
        flt_req_addr <= {line_of[flt_index], 6'd0};
        flt_req_tag <= flt_tag_wide[7:0];
        flt_req_set_mask <= (fop_of[flt_index] == FltUpdate) ? {PRESENCE_W{1'b0}} : link_bit(
            link_of[flt_index]
        );
        // A WriteBack first only looks its sender up, and clears it when it is presented
        flt_req_clear_mask <= ((fop_of[flt_index] == FltUpdate) && !ent_wb[flt_index]) ? link_bit(
            link_of[flt_index]
        ) : {PRESENCE_W{1'b0}};
        // Only a grant writes U
        flt_req_u_write <= (fop_of[flt_index] == FltRelease);
        if ((fop_of[flt_index] == FltRelease) && ent_read[flt_index]) begin
          flt_req_clear_mask <= ent_remote_clear[PRESENCE_W*flt_index+:PRESENCE_W];
        end
        flt_req_u_value <= (fop_of[flt_index] == FltRelease) &&
            ((state_of[flt_index] == MCB_STATE_E) || (state_of[flt_index] == MCB_STATE_M));
      end
    end
  end

  // Back-invalidation and remote-phase requests
  mcb_rr_pick #(
      .N(ENTRIES)
  ) u_se_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (se_request),
      .take      (se_valid && se_advance),
      .load      (se_load),
      .load_index(se_load_index),
      .pick_valid(se_valid),
      .pick_index(se_index)
  );

  assign se_advance = !se_req_valid || se_req_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      se_req_valid   <= 1'b0;
      se_req_addr    <= 48'd0;
      se_req_targets <= {PRESENCE_W{1'b0}};
      se_req_entry   <= 7'd0;
      se_req_kind    <= SeBackInv;
      se_req_fwd_link <= 2'd0;
      se_req_fwd_txnid <= 10'd0;
    end else if (se_advance) begin
      se_req_valid <= se_valid;
      if (se_valid) begin
        se_req_addr    <= {victim_line_of[se_index], 6'd0};
        se_req_targets <= victim_pres_of[se_index];
        se_req_entry   <= se_entry_wide[6:0];
        se_req_kind    <= SeBackInv;
        // Remote phase of a read (4S), forwarding to its requester
        if (ent_remote[se_index]) begin
          se_req_addr      <= {line_of[se_index], 6'd0};
          se_req_targets   <= ent_remote_targets[PRESENCE_W*se_index+:PRESENCE_W];
          se_req_kind      <= ent_remote_kind[2*se_index+:2];
          se_req_fwd_link  <= link_of[se_index];
          se_req_fwd_txnid <= txnid_of[se_index];
        end
      end
    end
  end

  assign flt_tag_wide = entry_txnid(1'b0, flt_index);
  assign se_entry_wide = entry_txnid(1'b0, se_index);
  assign offer_tag_wide = entry_txnid(1'b0, req_index[IndexW-1:0]);

  // Lookups carry the entry plus 128, so their answers are told apart from the entry's own
  assign lookup_tag_wide = entry_txnid(1'b1, lookup_index);

  // Comp to requesters. The header is read from the entry when the pick is taken, so a request
  // stays set until then and the entry is not freed before.
  /* verilator lint_off PINCONNECTEMPTY */
  mcb_rr_pick #(
      .N(ENTRIES)
  ) u_rsp_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (rsp_request),
      .take      (rsp_take),
      .load      (),
      .load_index(),
      .pick_valid(rsp_valid),
      .pick_index(rsp_index)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign rsp_advance = !ltx_rsp_valid || ltx_rsp_ready;
  assign rsp_take = rsp_valid && rsp_advance;
  assign rsp_take_index = rsp_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ltx_rsp_valid <= 1'b0;
      ltx_rsp_hdr   <= 128'd0;
      ltx_rsp_link  <= 2'd0;
    end else if (rsp_advance) begin
      ltx_rsp_valid <= rsp_valid;
      if (rsp_valid) begin
        ltx_rsp_hdr  <= response_hdr(MCB_LOP_COMP, 1'b0, MCB_STATE_I, txnid_of[rsp_index], 10'd0);
        // Grant of a read whose line was forwarded (4S). The Comp carries err when the home's link
        // to the forwarder is DOWN, because the line may then never reach the requester.
        if (ent_read[rsp_index]) begin
          ltx_rsp_hdr <= forward_comp_hdr(
              fwd_down_of[rsp_index],
              state_of[rsp_index],
              txnid_of[rsp_index],
              ent_grant_dbid[10*rsp_index+:10],
              ent_remote_fwd_socket[2*rsp_index+:2]
          );
        end
        ltx_rsp_link <= link_of[rsp_index];
      end
    end
  end

  // CompAck to the local home
  mcb_rr_pick #(
      .N(ENTRIES)
  ) u_ack_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (ack_request),
      .take      (ack_valid && ack_advance),
      .load      (ack_load),
      .load_index(ack_load_index),
      .pick_valid(ack_valid),
      .pick_index(ack_index)
  );

  assign ack_advance = !prx_rsp_out_valid || prx_rsp_out_ready;

  // Read the home's dbid at the take. The entry keeps it until its CompAck has left on
  // die_rsp_out, and the entry number travels with the CompAck to report that.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prx_rsp_out_valid <= 1'b0;
      prx_rsp_out_txnid <= 10'd0;
      prx_rsp_out_entry <= 7'd0;
    end else if (ack_advance) begin
      prx_rsp_out_valid <= ack_valid;
      if (ack_valid) begin
        prx_rsp_out_txnid <= dbid_of[ack_index];
        prx_rsp_out_entry <= ack_entry_wide[6:0];
      end
    end
  end

  assign ack_entry_wide = entry_txnid(1'b0, ack_index);

  assign prx_rsp_out_opcode = MCB_DRSP_COMP_ACK;
  assign prx_rsp_out_dbid = 10'd0;
  assign prx_rsp_out_state = MCB_STATE_I;
  assign prx_rsp_out_err = 1'b0;

  // Shared proxy functions
  `include "mcb_in_proxy_func.vh"
  `include "mcb_in_proxy_hdr.vh"

  // Comp after a forward (4S), naming the forwarding socket
  function automatic [127:0] forward_comp_hdr(input err, input [1:0] state, input [9:0] txnid,
                                              input [9:0] dbid, input [1:0] forwarder);
    begin
      forward_comp_hdr = response_hdr(MCB_LOP_COMP, err, state, txnid, dbid);
      forward_comp_hdr[MCB_HDR_FWD_BIT] = 1'b1;
      forward_comp_hdr[MCB_HDR_FWD_SOCKET_LSB+:MCB_SOCKET_W] = forwarder;
    end
  endfunction

endmodule
