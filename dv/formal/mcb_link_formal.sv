// Link transmitter, faulty channel and receiver, formal harness

module mcb_link_formal #(
    parameter integer SEQ_W = 3
) (
    input wire clk,

    // Offered traffic and consumer readiness
    input wire [3:0] offer,
    input wire req_kind,
    input wire [3:0] take,
    input wire req_free,
    input wire snp_free,

    // Forward channel faults
    input wire channel_drop,
    input wire channel_corrupt,
    input wire [543:0] corrupt_body,
    input wire [31:0] corrupt_crc,

    // Return path: feedback loss and credit return timing
    input wire feedback_drop,
    input wire credit_send,

    // Replay timer, sampled once out of reset
    input wire [3:0] timer_choice
);

  `include "mcb_flit.vh"

  localparam integer TagW = 6;
  localparam integer Credits = 3;
  localparam integer Depth = 4;
  localparam integer Classes = 4;
  localparam integer Lag = 2;

  // Edges from a request in B's _s2 to the replayed flit in B's _s2, through Lag, A and the channel
  localparam integer LoopCycles = 8;
  localparam [SEQ_W-1:0] Window = 1 << (SEQ_W - 1);

  // Bits that tell messages apart: opcode and tag of a header, and the tag of each data chunk
  localparam [127:0] HdrMask = (128'h1F << MCB_HDR_OP_LSB) |
      (((128'd1 << TagW) - 1) << MCB_HDR_TXNID_LSB);
  localparam [127:0] ChunkMask = (128'd1 << (TagW + 2)) - 1;
  localparam [511:0] LineMask = {4{ChunkMask}};
  localparam [543:0] BodyMask = {{4{HdrMask | ChunkMask}}, 32'hFFFF_FFFF};

  // Reset for the first cycle only
  reg started = 1'b0;
  wire rst_n = started;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // Hold one replay timer value for the whole run
  reg [3:0] timer_q = 4'd0;

  always @(posedge clk) begin
    if (!started) begin
      timer_q <= timer_choice;
    end
  end

  // Build each class header and line from its tag
  function automatic [127:0] header;
    input integer cls;
    input [TagW-1:0] tag;
    input write_back;
    reg [4:0] op;
    begin
      case (cls)
        0: op = write_back ? MCB_LOP_WRITE_BACK : MCB_LOP_READ_SHARED;
        1: op = MCB_LOP_SNP_SHARED;
        2: op = MCB_LOP_COMP;
        default: op = MCB_LOP_COMP_DATA;
      endcase
      header = 128'd0;
      header[MCB_HDR_OP_LSB+:MCB_LOP_W] = op;
      header[MCB_HDR_TXNID_LSB+:TagW] = tag;
    end
  endfunction

  function automatic [511:0] line;
    input integer cls;
    input [TagW-1:0] tag;
    input write_back;
    integer chunk;
    begin
      line = 512'd0;
      if ((cls == 3) || ((cls == 0) && write_back)) begin
        for (chunk = 0; chunk < 4; chunk = chunk + 1) begin
          line[chunk*128+:TagW+2] = {chunk[1:0], tag};
        end
      end
    end
  endfunction

  // Side A: transmitter under test, its own receiver replaced by the harness
  reg a_up_q = 1'b0;
  wire a_req_ready;
  wire a_snp_ready;
  wire a_rsp_ready;
  wire a_dat_ready;
  wire a_phy_valid;
  wire [575:0] a_phy_flit;
  wire a_limit_hit;
  wire feedback_valid;
  wire [SEQ_W-1:0] feedback_ack;
  wire feedback_req;
  wire feedback_epoch;
  wire credit_valid;
  wire [11:0] credit_count;
  reg [Classes-1:0][TagW-1:0] sent_q;
  reg req_wb_q;
  reg [Classes-1:0][TagW-1:0] got_q;

  /* verilator lint_off PINCONNECTEMPTY */
  mcb_link_tx #(
      .SEQ_W(SEQ_W),
      .REQ_CREDITS_MAX(Credits),
      .SNP_CREDITS(Credits),
      .RSP_CREDITS(Credits),
      .DAT_CREDITS(Credits),
      .QUEUE_DEPTH(2)
  ) u_a (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(offer[0]),
      .req_ready(a_req_ready),
      .req_hdr(header(0, sent_q[0], req_wb_q)),
      .req_data(line(0, sent_q[0], req_wb_q)),
      .snp_valid(offer[1]),
      .snp_ready(a_snp_ready),
      .snp_hdr(header(1, sent_q[1], 1'b0)),
      .rsp_valid(offer[2]),
      .rsp_ready(a_rsp_ready),
      .rsp_hdr(header(2, sent_q[2], 1'b0)),
      .dat_valid(offer[3]),
      .dat_ready(a_dat_ready),
      .dat_hdr(header(3, sent_q[3], 1'b0)),
      .dat_data(line(3, sent_q[3], 1'b0)),
      .rx_link_up(a_up_q),
      .rx_link_down(1'b0),
      .rx_init_seen(1'b1),
      .rx_ack_seq({SEQ_W{1'b1}}),
      .rx_replay_req(1'b0),
      .rx_replay_epoch(1'b0),
      .rx_peer_valid(feedback_valid),
      .rx_peer_ack(feedback_ack),
      .rx_peer_replay_req(feedback_req),
      .rx_peer_replay_epoch(feedback_epoch),
      .rx_peer_credit_valid(credit_valid),
      .rx_peer_credit(credit_count),
      .rx_return_req(8'd0),
      .rx_return_snp(8'd0),
      .rx_return_rsp(8'd0),
      .rx_return_dat(8'd0),
      .tx_return_take(),
      .tx_return_req(),
      .tx_return_snp(),
      .tx_return_rsp(),
      .tx_return_dat(),
      .cfg_replay_timer({12'd0, timer_q}),
      .cfg_replay_limit(8'd255),
      .tx_replay_limit_hit(a_limit_hit),
      .stat_replay(),
      .stat_replay_timeout(),
      .stat_credit_error(),
      .tx_loop_valid(),
      .tx_loop_cycles(),
      .phy_tx_valid(a_phy_valid),
      .phy_tx_flit(a_phy_flit),
      .rx_link_enabled(1'b1)
  );

  // Forward channel: one PHY stage that may drop a flit or corrupt it. A corrupted flit always has
  // a changed CRC field, and its control field and the bits that tell messages apart may change
  // too. Every other bit is zero in the messages the harness offers, so leaving it alone lets
  // constant folding remove it from the model.
  reg channel_valid_q = 1'b0;
  reg [575:0] channel_flit_q;
  wire [575:0] channel_flit;

  always @(posedge clk) begin
    channel_valid_q <= a_phy_valid && !channel_drop;
    channel_flit_q  <= a_phy_flit;
  end

  assign channel_flit = channel_corrupt ? {
    channel_flit_q[575:544] ^ corrupt_crc, channel_flit_q[543:0] ^ (corrupt_body & BodyMask)
  } : channel_flit_q;

  always @* begin
    if (channel_corrupt) begin
      assume (corrupt_crc != 32'd0);
    end
  end

  // Side B: receiver under test
  wire b_req_valid;
  wire [127:0] b_req_hdr;
  wire [511:0] b_req_data;
  wire b_snp_valid;
  wire [127:0] b_snp_hdr;
  wire b_rsp_valid;
  wire [127:0] b_rsp_hdr;
  wire b_dat_valid;
  wire [127:0] b_dat_hdr;
  wire [511:0] b_dat_data;
  wire b_link_up;
  wire b_link_down;
  wire [SEQ_W-1:0] b_ack;
  wire b_replay_req;
  wire b_replay_epoch;
  wire [7:0] b_return_req;
  wire [7:0] b_return_snp;
  wire [7:0] b_return_rsp;
  wire [7:0] b_return_dat;
  reg [1:0] req_held_q = 2'd0;
  reg [1:0] snp_held_q = 2'd0;
  wire b_req_free = req_free && (req_held_q != 2'd0);
  wire b_snp_free = snp_free && (snp_held_q != 2'd0);
  wire [2:0] return_req;
  wire [2:0] return_snp;
  wire [2:0] return_rsp;
  wire [2:0] return_dat;
  wire return_take;

  mcb_link_rx #(
      .SEQ_W(SEQ_W),
      .SNP_CREDITS(Credits),
      .RSP_CREDITS(Credits),
      .DAT_CREDITS(Credits),
      .REQ_DEPTH(Depth),
      .SNP_DEPTH(Depth),
      .RSP_DEPTH(Depth),
      .DAT_DEPTH(Depth)
  ) u_b (
      .clk(clk),
      .rst_n(rst_n),
      .phy_rx_valid(channel_valid_q),
      .phy_rx_flit(channel_flit),
      .req_valid(b_req_valid),
      .req_ready(take[0]),
      .req_hdr(b_req_hdr),
      .req_data(b_req_data),
      .snp_valid(b_snp_valid),
      .snp_ready(take[1]),
      .snp_hdr(b_snp_hdr),
      .rsp_valid(b_rsp_valid),
      .rsp_ready(take[2]),
      .rsp_hdr(b_rsp_hdr),
      .dat_valid(b_dat_valid),
      .dat_ready(take[3]),
      .dat_hdr(b_dat_hdr),
      .dat_data(b_dat_data),
      .req_credit_free(b_req_free),
      .snp_credit_free(b_snp_free),
      .cfg_req_credits(8'(Credits)),
      .tx_replay_limit_hit(1'b0),
      .tx_loop_valid(1'b1),
      .tx_loop_cycles(16'(LoopCycles)),
      .tx_return_take(return_take),
      .tx_return_req(return_req),
      .tx_return_snp(return_snp),
      .tx_return_rsp(return_rsp),
      .tx_return_dat(return_dat),
      .link_up(b_link_up),
      .link_down(b_link_down),
      .init_seen(),
      .ack_seq(b_ack),
      .replay_req(b_replay_req),
      .replay_epoch(b_replay_epoch),
      .peer_valid(),
      .peer_ack(),
      .peer_replay_req(),
      .peer_replay_epoch(),
      .peer_credit_valid(),
      .peer_credit(),
      .return_req(b_return_req),
      .return_snp(b_return_snp),
      .return_rsp(b_return_rsp),
      .return_dat(b_return_dat),
      .stat_crc_error(),
      .stat_seq_error(),
      .stat_peer_reset(),
      .stat_proto_error(),
      .cfg_link_enable(1'b1),
      .link_enabled()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Return path. B's acknowledge, request and epoch reach A after Lag cycles unless the flit
  // carrying them is lost. Credits travel in sequenced flits, which the reverse link replays, so
  // they are delayed but never lost.
  function automatic [2:0] clip;
    input [7:0] pending;
    begin
      clip = (pending > 8'd7) ? 3'd7 : pending[2:0];
    end
  endfunction

  assign return_take = credit_send && a_up_q && b_link_up;
  assign return_req = return_take ? clip(b_return_req) : 3'd0;
  assign return_snp = return_take ? clip(b_return_snp) : 3'd0;
  assign return_rsp = return_take ? clip(b_return_rsp) : 3'd0;
  assign return_dat = return_take ? clip(b_return_dat) : 3'd0;

  reg [Lag-1:0] back_valid_q = {Lag{1'b0}};
  reg [Lag-1:0][SEQ_W-1:0] back_ack_q;
  reg [Lag-1:0] back_req_q;
  reg [Lag-1:0] back_epoch_q;
  reg [Lag-1:0] back_up_q = {Lag{1'b0}};
  reg [Lag-1:0] back_credit_valid_q = {Lag{1'b0}};
  reg [Lag-1:0][11:0] back_credit_q;
  integer stage;

  always @(posedge clk) begin
    back_valid_q[0] <= b_link_up;
    back_up_q[0] <= b_link_up;
    back_ack_q[0] <= b_ack;
    back_req_q[0] <= b_replay_req;
    back_epoch_q[0] <= b_replay_epoch;
    back_credit_valid_q[0] <= return_take;
    back_credit_q[0] <= {return_dat, return_rsp, return_snp, return_req};
    for (stage = 1; stage < Lag; stage = stage + 1) begin
      back_valid_q[stage] <= back_valid_q[stage-1];
      back_up_q[stage] <= back_up_q[stage-1];
      back_ack_q[stage] <= back_ack_q[stage-1];
      back_req_q[stage] <= back_req_q[stage-1];
      back_epoch_q[stage] <= back_epoch_q[stage-1];
      back_credit_valid_q[stage] <= back_credit_valid_q[stage-1];
      back_credit_q[stage] <= back_credit_q[stage-1];
    end
    if (back_up_q[Lag-1]) begin
      a_up_q <= 1'b1;
    end
  end

  assign feedback_valid = back_valid_q[Lag-1] && !feedback_drop;
  assign feedback_ack = back_ack_q[Lag-1];
  assign feedback_req = back_req_q[Lag-1];
  assign feedback_epoch = back_epoch_q[Lag-1];
  assign credit_valid = back_credit_valid_q[Lag-1];
  assign credit_count = back_credit_q[Lag-1];

  // Entries held by B's proxy and snoop table until freed
  wire b_req_pop = b_req_valid && take[0];
  wire b_snp_pop = b_snp_valid && take[1];

  always @(posedge clk) begin
    if (!started) begin
      req_held_q <= 2'd0;
      snp_held_q <= 2'd0;
    end else begin
      req_held_q <= req_held_q + {1'b0, b_req_pop} - {1'b0, b_req_free};
      snp_held_q <= snp_held_q + {1'b0, b_snp_pop} - {1'b0, b_snp_free};
    end
  end

  // Scoreboard: tags offered and delivered per class
  wire [Classes-1:0] sent_now = offer & {a_dat_ready, a_rsp_ready, a_snp_ready, a_req_ready};
  wire [Classes-1:0] got_now = take & {b_dat_valid, b_rsp_valid, b_snp_valid, b_req_valid};
  reg [Classes-1:0][TagW:0] flight_q;
  integer cls;

  always @(posedge clk) begin
    for (cls = 0; cls < Classes; cls = cls + 1) begin
      if (!started) begin
        sent_q[cls] <= {TagW{1'b0}};
        got_q[cls] <= {TagW{1'b0}};
        flight_q[cls] <= {(TagW + 1) {1'b0}};
      end else begin
        if (sent_now[cls]) begin
          sent_q[cls] <= sent_q[cls] + 1'b1;
        end
        if (got_now[cls]) begin
          got_q[cls] <= got_q[cls] + 1'b1;
        end
        flight_q[cls] <= flight_q[cls] + sent_now[cls] - got_now[cls];
      end
    end
  end

  // Choose each REQ's kind freely when the one before it is taken, and keep the kinds of the REQs
  // in flight by tag. Credits and queues bound those to fewer than KindSlots.
  localparam integer KindSlots = 8;
  reg  [KindSlots-1:0] req_kinds_q;
  wire                 got_wb = req_kinds_q[got_q[0][2:0]];

  always @(posedge clk) begin
    if (!started) begin
      req_wb_q <= req_kind;
    end else if (sent_now[0]) begin
      req_wb_q <= req_kind;
      req_kinds_q[sent_q[0][2:0]] <= req_wb_q;
    end
  end

  a_req_kinds_fit :
  assert property (@(posedge clk) !started || (flight_q[0] < KindSlots));

  // Newest sequence number seen on the wire from A
  reg [SEQ_W-1:0] wire_next_q = {SEQ_W{1'b0}};
  wire [31:0] a_ctrl = a_phy_flit[31:0];
  wire a_sequenced = a_phy_valid && (a_ctrl[MCB_CTRL_KIND_LSB+:2] == MCB_KIND_SEQ);
  wire [SEQ_W-1:0] a_seq = a_ctrl[MCB_CTRL_SEQ_LSB+:SEQ_W];

  always @(posedge clk) begin
    if (started && a_sequenced && (a_seq == wire_next_q)) begin
      wire_next_q <= wire_next_q + 1'b1;
    end
  end

  // Every delivered message is the next one offered in its class: nothing repeated, reordered or
  // skipped. The opcode and tag identify a message, so only they and the tagged data bits are
  // compared, which lets the unused bits of the datapath fall out of the proof.
  function automatic same;
    input [127:0] seen_hdr;
    input [511:0] seen_line;
    input integer cls;
    input [TagW-1:0] tag;
    input write_back;
    begin
      same = (((seen_hdr ^ header(cls, tag, write_back)) & HdrMask) == 128'd0) &&
          (((seen_line ^ line(cls, tag, write_back)) & LineMask) == 512'd0);
    end
  endfunction

  a_req_in_order :
  assert property (@(posedge clk) !(started && got_now[0]) ||
      ((flight_q[0] != 0) && same(b_req_hdr, b_req_data, 0, got_q[0], got_wb)));
  a_snp_in_order :
  assert property (@(posedge clk) !(started && got_now[1]) ||
      ((flight_q[1] != 0) && same(b_snp_hdr, 512'd0, 1, got_q[1], 1'b0)));
  a_rsp_in_order :
  assert property (@(posedge clk) !(started && got_now[2]) ||
      ((flight_q[2] != 0) && same(b_rsp_hdr, 512'd0, 2, got_q[2], 1'b0)));
  a_dat_in_order :
  assert property (@(posedge clk) !(started && got_now[3]) ||
      ((flight_q[3] != 0) && same(b_dat_hdr, b_dat_data, 3, got_q[3], 1'b0)));

  // B acknowledges only flits A has sent, at most a window behind the newest
  a_ack_sent :
  assert property (@(posedge clk) !(started && b_link_up) ||
      (SEQ_W'(wire_next_q - 1'b1 - b_ack) <= Window));

  // Reach a replayed delivery, and deliveries after one and two sequence wraps
  reg       lost_q = 1'b0;
  reg [1:0] wraps_q = 2'd0;
  wire corrupt_sequenced = channel_corrupt && channel_valid_q &&
      (channel_flit_q[MCB_CTRL_KIND_LSB+:2] == MCB_KIND_SEQ);
  wire drop_sequenced = channel_drop && a_sequenced;
  wire delivered = |got_now;

  always @(posedge clk) begin
    if (started && (corrupt_sequenced || drop_sequenced)) begin
      lost_q <= 1'b1;
    end
    if (started && a_sequenced && (a_seq == {SEQ_W{1'b1}}) && (wire_next_q == {SEQ_W{1'b1}}) &&
        (wraps_q != 2'd3)) begin
      wraps_q <= wraps_q + 2'd1;
    end
  end

  c_req_line_and_header :
  cover property (@(posedge clk) u_b.req_line_valid_s2 && u_b.req_new_valid_s2);
  c_repeat_arrives :
  cover property (@(posedge clk) b_link_up && u_b.u_state.seq_kind_s2 &&
      (u_b.u_state.seq_s2 == SEQ_W'(u_b.u_state.expected_q - 1'b1)));
  c_replayed :
  cover property (@(posedge clk) lost_q && delivered);
  c_asked_again :
  cover property (@(posedge clk) u_b.u_state.waiting_q && u_b.u_state.ask_s2);
  c_wrapped :
  cover property (@(posedge clk) (wraps_q != 2'd0) && lost_q && delivered);
  c_wrapped_twice :
  cover property (@(posedge clk) (wraps_q >= 2'd2) && delivered);
  c_wrapped_twice_replayed :
  cover property (@(posedge clk) (wraps_q >= 2'd2) && lost_q && delivered);

  // Neither side takes the link down
  a_link_stays :
  assert property (@(posedge clk) !started || (!b_link_down && !a_limit_hit));

endmodule
