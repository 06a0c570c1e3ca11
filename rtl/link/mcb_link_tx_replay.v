// Link transmit sequence window and replay buffer

module mcb_link_tx_replay #(
    parameter integer SEQ_W   = 8,
    parameter integer STORE_W = 556,
    parameter integer LOOP_W  = 16
) (
    input wire clk,
    input wire rst_n,
    input wire link_active,

    // Peer feedback from the own receiver
    input wire             rx_peer_valid,
    input wire [SEQ_W-1:0] rx_peer_ack,
    input wire             rx_peer_replay_req,
    input wire             rx_peer_replay_epoch,

    // Configuration
    input wire [15:0] cfg_replay_timer,
    input wire [ 7:0] cfg_replay_limit,

    // Sequence allocation
    input  wire             seq_alloc,
    output wire [SEQ_W-1:0] seq_next,
    output wire             build_enable,
    output wire             squash,

    // Sequenced flit in the output stage
    input wire             sent_valid,
    input wire [SEQ_W-1:0] sent_seq,

    // Replay buffer write
    input wire               store_valid,
    input wire [  SEQ_W-1:0] store_seq,
    input wire [STORE_W-1:0] store_data,

    // Replayed flit, stage 2
    output wire               replay_send_s2,
    output wire [  SEQ_W-1:0] replay_seq_s2,
    output wire [STORE_W-1:0] replay_data_s2,

    // Replay loop measured from the ack round trip
    output wire              loop_valid,
    output wire [LOOP_W-1:0] loop_cycles,

    // Status
    output wire tx_replay_limit_hit,
    output wire stat_replay,
    output wire stat_replay_timeout
);

  localparam integer AddrW = SEQ_W - 1;
  localparam integer Depth = 1 << AddrW;
  localparam [SEQ_W-1:0] Window = Depth[SEQ_W-1:0];
  localparam [SEQ_W-1:0] SeqOne = 1;
  localparam integer TimerW = 16;
  localparam integer StreakW = 9;

  reg  [  SEQ_W-1:0] seq_next_q;
  reg  [  SEQ_W-1:0] peer_ack_q;
  reg                window_full_q;
  reg                epoch_served_q;
  reg                replay_active_q;
  reg  [  SEQ_W-1:0] replay_ptr_q;
  reg                held_valid_q;
  reg  [  SEQ_W-1:0] held_seq_q;
  reg  [STORE_W-1:0] held_data_q;
  reg                read_send_s2_q;
  reg                read_held_s2_q;
  reg  [  SEQ_W-1:0] read_seq_s2_q;
  reg  [ TimerW-1:0] timer_q;
  reg  [StreakW-1:0] streak_q;
  reg                limit_hit_q;
  reg                stat_replay_q;
  reg                stat_timeout_q;
  reg  [  SEQ_W-1:0] wire_next_q;
  reg                probe_open_q;
  reg  [  SEQ_W-1:0] probe_seq_q;
  reg  [ LOOP_W-1:0] probe_count_q;
  reg                loop_valid_q;
  reg  [ LOOP_W-1:0] loop_q;

  // Accept acks inside the outstanding window only
  wire [  SEQ_W-1:0] outstanding;
  wire [  SEQ_W-1:0] ack_distance;
  wire               peer_seen;
  wire               ack_accept;
  wire               ack_progress;
  wire [  SEQ_W-1:0] peer_ack_new;

  assign peer_seen = rx_peer_valid && link_active;
  assign outstanding = seq_next_q - peer_ack_q - SeqOne;
  assign ack_distance = rx_peer_ack - peer_ack_q;
  assign ack_accept = peer_seen && (ack_distance <= outstanding);
  assign ack_progress = ack_accept && (ack_distance != {SEQ_W{1'b0}});
  assign peer_ack_new = ack_accept ? rx_peer_ack : peer_ack_q;

  // Start a replay on a new epoch or on timer expiry
  wire             request_start;
  wire             timer_expired;
  wire             timer_start;
  wire             replay_start;
  wire [SEQ_W-1:0] replay_from;

  assign request_start = peer_seen && rx_peer_replay_req &&
      (rx_peer_replay_epoch != epoch_served_q);
  assign timer_expired = link_active && (outstanding != {SEQ_W{1'b0}}) && !ack_progress &&
      (timer_q >= cfg_replay_timer);
  assign timer_start = timer_expired && !request_start;
  assign replay_start = request_start || timer_expired;
  assign replay_from = (request_start ? peer_ack_new : peer_ack_q) + SeqOne;

  // Read one stored flit a cycle from the start, and let new flits resume on the last read
  wire replay_read;
  wire replay_last;

  assign replay_read = replay_active_q && (replay_ptr_q != seq_next_q);
  assign replay_last = replay_active_q && ((replay_ptr_q == seq_next_q) ||
      (replay_ptr_q + SeqOne == seq_next_q));

  assign build_enable = link_active && !window_full_q && (!replay_active_q || replay_last);

  // Send flits in stages 1 and 2 at a replay start as idle flits. They are stored and resent in order.
  assign squash = replay_start;

  // Share the single port between the new flit and the replay
  // The flit in stage 1 during the first replay read cannot be written then. It waits in the held
  // register and is written, and sent from there, when the replay reaches it, as it is the newest.
  wire store_hit;
  wire held_hit;
  wire store_defer;
  wire ram_write_store;
  wire ram_write_held;
  wire ram_read;

  assign store_hit = replay_read && store_valid && (replay_ptr_q == store_seq);
  assign held_hit = replay_read && held_valid_q && (replay_ptr_q == held_seq_q);
  assign store_defer = replay_read && store_valid && !store_hit;
  assign ram_write_store = store_valid && !store_defer;
  assign ram_write_held = held_hit;
  assign ram_read = replay_read && !store_hit && !held_hit;

  // Sequence window and served epoch
  // Every good flit records its epoch as served, not only a replay start. A flit without the
  // request carries the epoch of the peer's last episode, which keeps the two in step when every
  // request of an episode was lost and the timer recovered.
  wire [SEQ_W-1:0] seq_next_new;
  wire [SEQ_W-1:0] outstanding_new;

  assign seq_next_new = seq_alloc ? seq_next_q + SeqOne : seq_next_q;
  assign outstanding_new = seq_next_new - peer_ack_new - SeqOne;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_next_q <= {SEQ_W{1'b0}};
      peer_ack_q <= {SEQ_W{1'b1}};
      window_full_q <= 1'b0;
      epoch_served_q <= 1'b0;
    end else begin
      seq_next_q <= seq_next_new;
      peer_ack_q <= peer_ack_new;
      window_full_q <= outstanding_new == Window;
      if (peer_seen) begin
        epoch_served_q <= rx_peer_replay_epoch;
      end
    end
  end

  // Replay pointer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_active_q <= 1'b0;
      replay_ptr_q <= {SEQ_W{1'b0}};
      held_valid_q <= 1'b0;
      held_seq_q <= {SEQ_W{1'b0}};
      read_send_s2_q <= 1'b0;
      read_held_s2_q <= 1'b0;
      read_seq_s2_q <= {SEQ_W{1'b0}};
    end else begin
      if (replay_start) begin
        replay_active_q <= 1'b1;
        replay_ptr_q <= replay_from;
      end else begin
        if (replay_last || !link_active) begin
          replay_active_q <= 1'b0;
        end
        if (replay_read) begin
          replay_ptr_q <= replay_ptr_q + SeqOne;
        end
      end
      if (store_defer) begin
        held_valid_q <= 1'b1;
        held_seq_q   <= store_seq;
      end else if (held_hit || !link_active) begin
        held_valid_q <= 1'b0;
      end
      read_send_s2_q <= replay_read && !replay_start;
      read_held_s2_q <= store_hit || held_hit;
      if (replay_read) begin
        read_seq_s2_q <= replay_ptr_q;
      end
    end
  end

  always @(posedge clk) begin
    if (store_hit || store_defer) begin
      held_data_q <= store_data;
    end
  end

  // Replay timer and consecutive replay count
  // A request that finds every flit acknowledged resends nothing and leaves the count alone.
  wire               replay_counted;
  wire [StreakW-1:0] streak_new;

  assign replay_counted = replay_start && (replay_from != seq_next_q);
  assign streak_new = replay_counted ?
      (ack_progress ? {{(StreakW - 1) {1'b0}}, 1'b1} :
       (&streak_q) ? streak_q : streak_q + {{(StreakW - 1) {1'b0}}, 1'b1}) :
      (ack_progress ? {StreakW{1'b0}} : streak_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_q <= {TimerW{1'b0}};
      streak_q <= {StreakW{1'b0}};
      limit_hit_q <= 1'b0;
      stat_replay_q <= 1'b0;
      stat_timeout_q <= 1'b0;
    end else begin
      if (timer_expired || ack_progress || !link_active || (outstanding == {SEQ_W{1'b0}})) begin
        timer_q <= {TimerW{1'b0}};
      end else if (!(&timer_q)) begin
        timer_q <= timer_q + {{(TimerW - 1) {1'b0}}, 1'b1};
      end
      streak_q <= streak_new;
      if (streak_new > {1'b0, cfg_replay_limit}) begin
        limit_hit_q <= 1'b1;
      end
      stat_replay_q  <= replay_start;
      stat_timeout_q <= timer_start;
    end
  end

  // Time the ack round trip of one new flit at a time and keep the least replay loop
  // The count starts at 2 so that it ends at the round trip plus the one cycle by which a replay
  // answers later than an ack, which is the loop that the own receiver counts.
  localparam [LOOP_W-1:0] ProbeFirst = 2;

  // A flit is new on the wire the first time its seq is sent, which for a flit squashed at a replay
  // start is its replayed copy. A round trip that spans a replay start is dropped, because a peer
  // that drops the flit acks it only after a replay.
  wire sent_new;
  wire probe_start;
  wire probe_spoiled;
  wire probe_done;
  wire [SEQ_W-1:0] probe_distance;

  assign sent_new = link_active && sent_valid && (sent_seq == wire_next_q);
  assign probe_distance = probe_seq_q - peer_ack_q;
  assign probe_spoiled = replay_start;
  assign probe_done = probe_open_q && ack_accept && (probe_distance <= ack_distance) &&
      !probe_spoiled;
  assign probe_start = sent_new && !probe_open_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wire_next_q <= {SEQ_W{1'b0}};
      probe_open_q <= 1'b0;
      probe_seq_q <= {SEQ_W{1'b0}};
      probe_count_q <= {LOOP_W{1'b0}};
      loop_valid_q <= 1'b0;
      loop_q <= {LOOP_W{1'b1}};
    end else begin
      if (sent_new) begin
        wire_next_q <= wire_next_q + SeqOne;
      end
      if (!link_active || probe_done || probe_spoiled) begin
        probe_open_q <= 1'b0;
      end else if (probe_start) begin
        probe_open_q <= 1'b1;
        probe_seq_q  <= sent_seq;
      end
      if (probe_start) begin
        probe_count_q <= ProbeFirst;
      end else if (!(&probe_count_q)) begin
        probe_count_q <= probe_count_q + 1'b1;
      end
      if (probe_done) begin
        loop_valid_q <= 1'b1;
        if (probe_count_q < loop_q) begin
          loop_q <= probe_count_q;
        end
      end
    end
  end

  // Replay buffer
  wire [  AddrW-1:0] ram_addr;
  wire [STORE_W-1:0] ram_wdata;
  wire [STORE_W-1:0] ram_rdata;

  assign ram_addr = ram_write_store ? store_seq[AddrW-1:0] :
      ram_write_held ? held_seq_q[AddrW-1:0] : replay_ptr_q[AddrW-1:0];
  assign ram_wdata = ram_write_store ? store_data : held_data_q;

  mcb_ram_sp #(
      .DEPTH(Depth),
      .WIDTH(STORE_W)
  ) u_buffer (
      .clk  (clk),
      .ce   (ram_write_store || ram_write_held || ram_read),
      .we   (ram_write_store || ram_write_held),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  assign replay_data_s2 = read_held_s2_q ? held_data_q : ram_rdata;
  assign seq_next = seq_next_q;
  assign replay_send_s2 = read_send_s2_q;
  assign replay_seq_s2 = read_seq_s2_q;
  assign loop_valid = loop_valid_q;
  assign loop_cycles = loop_q;
  assign tx_replay_limit_hit = limit_hit_q;
  assign stat_replay = stat_replay_q;
  assign stat_replay_timeout = stat_timeout_q;

endmodule
