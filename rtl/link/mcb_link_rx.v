// Link receiver

module mcb_link_rx #(
    parameter integer SEQ_W = 8,
    /* verilator lint_off UNUSEDPARAM */
    // Kept so that both link units take the same parameter list
    parameter integer SOCKET_W = 2,
    /* verilator lint_on UNUSEDPARAM */
    parameter integer SNP_CREDITS = 64,
    parameter integer RSP_CREDITS = 128,
    parameter integer DAT_CREDITS = 128,
    parameter integer REQ_DEPTH = 128,
    parameter integer SNP_DEPTH = 64,
    parameter integer RSP_DEPTH = 128,
    parameter integer DAT_DEPTH = 128,
    parameter integer LOOP_W = 16
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              phy_rx_valid,
    input  wire [     575:0] phy_rx_flit,
    output wire              req_valid,
    input  wire              req_ready,
    output wire [     127:0] req_hdr,
    output wire [     511:0] req_data,
    output wire              snp_valid,
    input  wire              snp_ready,
    output wire [     127:0] snp_hdr,
    output wire              rsp_valid,
    input  wire              rsp_ready,
    output wire [     127:0] rsp_hdr,
    output wire              dat_valid,
    input  wire              dat_ready,
    output wire [     127:0] dat_hdr,
    output wire [     511:0] dat_data,
    input  wire              req_credit_free,
    input  wire              snp_credit_free,
    input  wire [       7:0] cfg_req_credits,
    input  wire              tx_replay_limit_hit,
    input  wire              tx_loop_valid,
    input  wire [LOOP_W-1:0] tx_loop_cycles,
    input  wire              tx_return_take,
    input  wire [       2:0] tx_return_req,
    input  wire [       2:0] tx_return_snp,
    input  wire [       2:0] tx_return_rsp,
    input  wire [       2:0] tx_return_dat,
    output wire              link_up,
    output wire              link_down,
    output wire              init_seen,
    output wire [ SEQ_W-1:0] ack_seq,
    output wire              replay_req,
    output wire              replay_epoch,
    output wire              peer_valid,
    output wire [ SEQ_W-1:0] peer_ack,
    output wire              peer_replay_req,
    output wire              peer_replay_epoch,
    output wire              peer_credit_valid,
    output wire [      11:0] peer_credit,
    output wire [       7:0] return_req,
    output wire [       7:0] return_snp,
    output wire [       7:0] return_rsp,
    output wire [       7:0] return_dat,
    output wire              stat_crc_error,
    output wire              stat_seq_error,
    output wire              stat_peer_reset,
    output reg               stat_proto_error,
    input  wire              cfg_link_enable,
    output wire              link_enabled
);

  // Only the flit layout is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mcb_flit.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer FlitW = MCB_FLIT_W;
  localparam integer BodyW = MCB_FLIT_BODY_W;
  localparam integer CtrlW = MCB_CTRL_W;
  localparam integer SlotW = MCB_SLOT_W;
  localparam integer SlotsW = MCB_SLOTS * MCB_SLOT_W;
  localparam integer LineW = MCB_DATA_SLOTS * MCB_SLOT_W;
  localparam integer CrcW = MCB_CRC_W;
  localparam integer ReqW = SlotW + LineW;
  localparam integer PendingW = 8;

  // REQ and SNP headers are kept up to the address, the last field they carry
  localparam integer AddrHdrW = MCB_HDR_ADDR_LSB + MCB_HDR_ADDR_W;
  localparam integer ReqKeepW = AddrHdrW + LineW;

  // RSP and DAT headers are kept without the class bits and without the unused upper fields
  localparam integer PackedHdrW = 32;
  localparam integer HdrKeepW = PackedHdrW + MCB_CLASS_W;
  localparam integer OpLowW = MCB_LOP_W - MCB_CLASS_W;
  localparam integer DatW = LineW + PackedHdrW;

  // Each RSP entry carries the count of snoops that arrived before it
  localparam integer SnpCountW = $clog2(SNP_DEPTH) + 1;
  localparam integer RspEntryW = SnpCountW + PackedHdrW;

  localparam [PendingW-1:0] SnpAdvertised = SNP_CREDITS[PendingW-1:0];
  localparam [PendingW-1:0] RspAdvertised = RSP_CREDITS[PendingW-1:0];
  localparam [PendingW-1:0] DatAdvertised = DAT_CREDITS[PendingW-1:0];

  // Input register
  reg                        valid_s1;
  reg  [          FlitW-1:0] flit_s1;

  // CRC check stage
  wire [           CrcW-1:0] crc_s1;
  reg                        valid_s2;
  reg                        crc_good_s2;
  reg  [          CtrlW-1:0] ctrl_s2;
  reg  [         SlotsW-1:0] slots_s2;

  // Sequence check and unpack stage
  wire                       accept_s2;
  wire                       start_s2;
  wire                       kind_error_s2;
  wire                       malformed_s2;
  wire                       req_line_valid_s2;
  wire                       req_new_valid_s2;
  wire [          SlotW-1:0] req_new_hdr_s2;
  wire                       snp_valid_s2;
  wire                       rsp_valid_s2;
  /* verilator lint_off UNUSEDSIGNAL */
  // Header bits above the address are not stored, nor the class bits of an RSP header
  wire [          SlotW-1:0] snp_hdr_s2;
  wire [          SlotW-1:0] rsp_hdr_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                       dat_valid_s2;
  wire [          SlotW-1:0] line_hdr_s2;
  wire [          LineW-1:0] line_data_s2;
  wire [                2:0] drop_req_s3;
  wire [                2:0] drop_snp_s3;
  wire [                2:0] drop_rsp_s3;
  wire [                2:0] drop_dat_s3;

  // Class queues and buffers
  reg                        req_hold_valid_q;
  reg  [           ReqW-1:0] req_hold_q;
  wire                       req_push;
  /* verilator lint_off UNUSEDSIGNAL */
  // Header bits above the address are not stored
  wire [           ReqW-1:0] req_push_data;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [       ReqKeepW-1:0] req_out_data;
  wire                       req_overflow;
  wire [       AddrHdrW-1:0] snp_out_data;
  wire                       snp_overflow;
  wire                       snp_head_valid;
  wire [      RspEntryW-1:0] rsp_out_data;
  wire                       rsp_overflow;
  wire [           DatW-1:0] dat_out_data;
  wire                       dat_overflow;

  // Occupancies, read by the bound checker except for RSP
  wire [$clog2(RSP_DEPTH):0] rsp_count;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(REQ_DEPTH):0] req_count;
  wire [$clog2(SNP_DEPTH):0] snp_count;
  wire [$clog2(DAT_DEPTH):0] dat_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Credits pending return
  reg  [       PendingW-1:0] pending_req_q;
  reg  [       PendingW-1:0] pending_snp_q;
  reg  [       PendingW-1:0] pending_rsp_q;
  reg  [       PendingW-1:0] pending_dat_q;

  // Sample the PHY, ignoring every flit while the link is disabled
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      crc_good_s2 <= 1'b0;
    end else begin
      valid_s1 <= phy_rx_valid && link_enabled;
      valid_s2 <= valid_s1;
      crc_good_s2 <= (crc_s1 == flit_s1[MCB_CRC_LSB+:CrcW]);
    end
  end

  // Carry the flit to the unpack stage
  always @(posedge clk) begin
    if (phy_rx_valid) begin
      flit_s1 <= phy_rx_flit;
    end
    if (valid_s1) begin
      ctrl_s2  <= flit_s1[0+:CtrlW];
      slots_s2 <= flit_s1[MCB_SLOT0_LSB+:SlotsW];
    end
  end

  // Check the CRC over the body
  mcb_crc32 u_crc (
      .body(flit_s1[BodyW-1:0]),
      .crc (crc_s1)
  );

  // Link state, sequence check and peer fields
  mcb_link_rx_state #(
      .SEQ_W (SEQ_W),
      .LOOP_W(LOOP_W)
  ) u_state (
      .clk(clk),
      .rst_n(rst_n),
      .valid_s2(valid_s2),
      .crc_good_s2(crc_good_s2),
      .ctrl_s2(ctrl_s2),
      .tx_replay_limit_hit(tx_replay_limit_hit),
      .tx_loop_valid(tx_loop_valid),
      .tx_loop_cycles(tx_loop_cycles),
      .cfg_link_enable(cfg_link_enable),
      .accept_s2(accept_s2),
      .start_s2(start_s2),
      .kind_error_s2(kind_error_s2),
      .link_up(link_up),
      .link_down(link_down),
      .init_seen(init_seen),
      .ack_seq(ack_seq),
      .replay_req(replay_req),
      .replay_epoch(replay_epoch),
      .peer_valid(peer_valid),
      .peer_ack(peer_ack),
      .peer_replay_req(peer_replay_req),
      .peer_replay_epoch(peer_replay_epoch),
      .peer_credit_valid(peer_credit_valid),
      .peer_credit(peer_credit),
      .stat_crc_error(stat_crc_error),
      .stat_seq_error(stat_seq_error),
      .stat_peer_reset(stat_peer_reset),
      .link_enabled(link_enabled)
  );

  // Slot stream
  mcb_link_rx_unpack u_unpack (
      .clk(clk),
      .rst_n(rst_n),
      .slots_s1(flit_s1[MCB_SLOT0_LSB+:SlotsW]),
      .slots_s2(slots_s2),
      .accept_s2(accept_s2),
      .malformed_s2(malformed_s2),
      .req_line_valid_s2(req_line_valid_s2),
      .req_new_valid_s2(req_new_valid_s2),
      .req_new_hdr_s2(req_new_hdr_s2),
      .snp_valid_s2(snp_valid_s2),
      .snp_hdr_s2(snp_hdr_s2),
      .rsp_valid_s2(rsp_valid_s2),
      .rsp_hdr_s2(rsp_hdr_s2),
      .dat_valid_s2(dat_valid_s2),
      .line_hdr_s2(line_hdr_s2),
      .line_data_s2(line_data_s2),
      .drop_req_s3(drop_req_s3),
      .drop_snp_s3(drop_snp_s3),
      .drop_rsp_s3(drop_rsp_s3),
      .drop_dat_s3(drop_dat_s3)
  );

  // A WriteBack that completes can meet a new REQ in the same flit, and the younger one is held.
  // The next flit then completes at most one REQ, so one held message always drains.
  wire [ReqW-1:0] req_line_s2 = {line_data_s2, line_hdr_s2};
  wire [ReqW-1:0] req_new_s2 = {{LineW{1'b0}}, req_new_hdr_s2};

  assign req_push = req_hold_valid_q || req_line_valid_s2 || req_new_valid_s2;
  assign req_push_data = req_hold_valid_q ? req_hold_q :
      (req_line_valid_s2 ? req_line_s2 : req_new_s2);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_hold_valid_q <= 1'b0;
    end else begin
      req_hold_valid_q <= (req_hold_valid_q && (req_line_valid_s2 || req_new_valid_s2)) ||
          (req_line_valid_s2 && req_new_valid_s2);
    end
  end

  always @(posedge clk) begin
    if (req_hold_valid_q && req_line_valid_s2) begin
      req_hold_q <= req_line_s2;
    end else if (req_new_valid_s2) begin
      req_hold_q <= req_new_s2;
    end
  end

  // REQ buffer to the inbound proxy. The proxy takes one request a cycle from every link, so
  // the buffer holds every credit the link can advertise.
  mcb_link_rx_buffer #(
      .WIDTH(ReqKeepW),
      .DEPTH(REQ_DEPTH)
  ) u_req_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(req_push),
      .in_data({req_push_data[SlotW+:LineW], req_push_data[0+:AddrHdrW]}),
      .out_valid(req_valid),
      .out_ready(req_ready),
      .out_data(req_out_data),
      .count(req_count),
      .overflow(req_overflow)
  );

  assign req_hdr  = {{(SlotW - AddrHdrW) {1'b0}}, req_out_data[0+:AddrHdrW]};
  assign req_data = req_out_data[AddrHdrW+:LineW];

  // SNP buffer to the remote-snoop table, sized like the REQ buffer for the same reason
  wire snp_open;

  mcb_link_rx_buffer #(
      .WIDTH(AddrHdrW),
      .DEPTH(SNP_DEPTH)
  ) u_snp_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(snp_valid_s2),
      .in_data(snp_hdr_s2[0+:AddrHdrW]),
      .out_valid(snp_head_valid),
      .out_ready(snp_ready && snp_open),
      .out_data(snp_out_data),
      .count(snp_count),
      .overflow(snp_overflow)
  );

  assign snp_hdr = {{(SlotW - AddrHdrW) {1'b0}}, snp_out_data};

  // Count the snoops in and out, and tag each RSP with the count of snoops before it. A snoop
  // follows the RSP message of its own flit, because the transmitter places headers by class and
  // the slot order says nothing about which was sent first.
  reg  [SnpCountW-1:0] snp_in_count_q;
  reg  [SnpCountW-1:0] snp_out_count_q;
  wire                 snp_push = snp_valid_s2 && !snp_overflow;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_in_count_q  <= {SnpCountW{1'b0}};
      snp_out_count_q <= {SnpCountW{1'b0}};
    end else begin
      if (snp_push) begin
        snp_in_count_q <= snp_in_count_q + 1'b1;
      end
      if (snp_valid && snp_ready) begin
        snp_out_count_q <= snp_out_count_q + 1'b1;
      end
    end
  end

  // RSP buffer
  mcb_link_rx_buffer #(
      .WIDTH(RspEntryW),
      .DEPTH(RSP_DEPTH)
  ) u_rsp_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rsp_valid_s2),
      .in_data({snp_in_count_q, rsp_hdr_s2[HdrKeepW-1:MCB_LOP_W], rsp_hdr_s2[OpLowW-1:0]}),
      .out_valid(rsp_valid),
      .out_ready(rsp_ready),
      .out_data(rsp_out_data),
      .count(rsp_count),
      .overflow(rsp_overflow)
  );

  // Offer the head snoop once every RSP message that arrived before it has been taken, which holds
  // while its index is below the tag of the oldest buffered RSP. A shown snoop stays offered because
  // an RSP read from the RAM can leave the output queue empty for a cycle.
  wire [SnpCountW-1:0] rsp_head_tag = rsp_out_data[PackedHdrW+:SnpCountW];
  wire                 rsp_empty = (rsp_count == 0);
  reg                  snp_shown_q;

  assign snp_open  = snp_shown_q || rsp_empty || (rsp_valid && (rsp_head_tag != snp_out_count_q));
  assign snp_valid = snp_head_valid && snp_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_shown_q <= 1'b0;
    end else begin
      snp_shown_q <= snp_valid && !snp_ready;
    end
  end

  assign rsp_hdr = {
    {(SlotW - HdrKeepW) {1'b0}},
    rsp_out_data[PackedHdrW-1:OpLowW],
    MCB_CLASS_RSP,
    rsp_out_data[OpLowW-1:0]
  };

  // DAT line buffer, bypassed when empty
  mcb_link_rx_buffer #(
      .WIDTH(DatW),
      .DEPTH(DAT_DEPTH)
  ) u_dat_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(dat_valid_s2),
      .in_data({line_data_s2, line_hdr_s2[HdrKeepW-1:MCB_LOP_W], line_hdr_s2[OpLowW-1:0]}),
      .out_valid(dat_valid),
      .out_ready(dat_ready),
      .out_data(dat_out_data),
      .count(dat_count),
      .overflow(dat_overflow)
  );

  assign dat_hdr = {
    {(SlotW - HdrKeepW) {1'b0}},
    dat_out_data[PackedHdrW-1:OpLowW],
    MCB_CLASS_DAT,
    dat_out_data[OpLowW-1:0]
  };
  assign dat_data = dat_out_data[PackedHdrW+:LineW];

  // Count protocol errors: malformed flit, unknown kind, or a class buffer with no room
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_proto_error <= 1'b0;
    end else begin
      stat_proto_error <= (accept_s2 && malformed_s2) || kind_error_s2 ||
          req_overflow || snp_overflow || rsp_overflow || dat_overflow;
    end
  end

  // Load the advertised credits at link-up, then add every freed entry and every message
  // dropped from a malformed flit
  wire rsp_pop = rsp_valid && rsp_ready;
  wire dat_pop = dat_valid && dat_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_req_q <= {PendingW{1'b0}};
      pending_snp_q <= {PendingW{1'b0}};
      pending_rsp_q <= {PendingW{1'b0}};
      pending_dat_q <= {PendingW{1'b0}};
    end else if (link_down) begin
      pending_req_q <= {PendingW{1'b0}};
      pending_snp_q <= {PendingW{1'b0}};
      pending_rsp_q <= {PendingW{1'b0}};
      pending_dat_q <= {PendingW{1'b0}};
    end else begin
      pending_req_q <= (start_s2 ? cfg_req_credits : pending_req_q) +
          {{(PendingW - 1) {1'b0}}, req_credit_free} + {{(PendingW - 3) {1'b0}}, drop_req_s3} -
          {{(PendingW - 3) {1'b0}}, tx_return_take ? tx_return_req : 3'd0};
      pending_snp_q <= (start_s2 ? SnpAdvertised : pending_snp_q) +
          {{(PendingW - 1) {1'b0}}, snp_credit_free} + {{(PendingW - 3) {1'b0}}, drop_snp_s3} -
          {{(PendingW - 3) {1'b0}}, tx_return_take ? tx_return_snp : 3'd0};
      pending_rsp_q <= (start_s2 ? RspAdvertised : pending_rsp_q) +
          {{(PendingW - 1) {1'b0}}, rsp_pop} + {{(PendingW - 3) {1'b0}}, drop_rsp_s3} -
          {{(PendingW - 3) {1'b0}}, tx_return_take ? tx_return_rsp : 3'd0};
      pending_dat_q <= (start_s2 ? DatAdvertised : pending_dat_q) +
          {{(PendingW - 1) {1'b0}}, dat_pop} + {{(PendingW - 3) {1'b0}}, drop_dat_s3} -
          {{(PendingW - 3) {1'b0}}, tx_return_take ? tx_return_dat : 3'd0};
    end
  end

  assign return_req = pending_req_q;
  assign return_snp = pending_snp_q;
  assign return_rsp = pending_rsp_q;
  assign return_dat = pending_dat_q;

endmodule
