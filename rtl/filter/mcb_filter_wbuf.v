// Filter write buffer

module mcb_filter_wbuf #(
    parameter integer DEPTH  = 4,
    parameter integer SET_W  = 12,
    parameter integer BANK_W = 2,
    parameter integer WORD_W = 559
) (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire                                  write_valid,
    input  wire                                  push_valid,
    input  wire [                     SET_W-1:0] push_set,
    input  wire [                    WORD_W-1:0] push_word,
    input  wire [               (1<<BANK_W)-1:0] bank_free,
    output reg  [               (1<<BANK_W)-1:0] drain_valid,
    output reg  [(1<<BANK_W)*(SET_W-BANK_W)-1:0] drain_row,
    output reg  [        (1<<BANK_W)*WORD_W-1:0] drain_word,
    output wire [                     DEPTH-1:0] entry_valid,
    output wire [               DEPTH*SET_W-1:0] entry_set,
    input  wire [                     SET_W-1:0] lk_set,
    output reg                                   lk_hit,
    output reg  [                    WORD_W-1:0] lk_word,
    input  wire [                     SET_W-1:0] read_set,
    output reg                                   read_hit,
    output reg  [                    WORD_W-1:0] read_word,
    output wire [               $clog2(DEPTH):0] count
);

  localparam integer Banks = 1 << BANK_W;
  localparam integer RowW = SET_W - BANK_W;
  localparam integer CountW = $clog2(DEPTH) + 1;

  reg [       DEPTH-1:0] valid_q;
  reg [       SET_W-1:0] set_q      [0:DEPTH-1];
  reg [DEPTH*WORD_W-1:0] word_q;
  reg [       DEPTH-1:0] drain_slot;
  reg [       DEPTH-1:0] push_slot;
  reg [       DEPTH-1:0] same_slot;
  reg [       DEPTH-1:0] drop_slot;
  reg [       DEPTH-1:0] bank_hold;
  reg [      CountW-1:0] fill;

  // Drain the lowest entry of every free bank
  always @* begin : drain
    integer bank;
    integer slot;
    reg found;
    drain_slot  = {DEPTH{1'b0}};
    drain_valid = {Banks{1'b0}};
    drain_row   = {(Banks * RowW) {1'b0}};
    drain_word  = {(Banks * WORD_W) {1'b0}};
    for (bank = 0; bank < Banks; bank = bank + 1) begin
      found = 1'b0;
      for (slot = 0; slot < DEPTH; slot = slot + 1) begin
        bank_hold[slot] = valid_q[slot] && (set_q[slot][BANK_W-1:0] == bank[BANK_W-1:0]);
        if (bank_hold[slot] && !found) begin
          found = 1'b1;
          if (bank_free[bank]) begin
            drain_slot[slot] = 1'b1;
            drain_valid[bank] = 1'b1;
            drain_row[bank*RowW+:RowW] = set_q[slot][SET_W-1:BANK_W];
            drain_word[bank*WORD_W+:WORD_W] = word_q[slot*WORD_W+:WORD_W];
          end
        end
      end
    end
  end

  // Find the entry of the written set; the buffer holds at most one per set
  always @* begin : same_set
    integer slot;
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      same_slot[slot] = valid_q[slot] && (set_q[slot] == push_set);
    end
  end

  // Replace the entry of a blocked write's set, else take the lowest free slot. A write that
  // got its bank drops the entry instead, because the written word was computed from it.
  always @* begin : place
    integer slot;
    reg found;
    found = 1'b0;
    push_slot = {DEPTH{1'b0}};
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      if (!valid_q[slot] && !found) begin
        found = 1'b1;
        push_slot[slot] = push_valid;
      end
    end
    if (same_slot != {DEPTH{1'b0}}) begin
      push_slot = push_valid ? same_slot : {DEPTH{1'b0}};
    end
    drop_slot = (write_valid && !push_valid) ? same_slot : {DEPTH{1'b0}};
  end

  // Find a set's buffered word, for the lookup and for the compare stage
  function automatic [WORD_W:0] search(input [SET_W-1:0] set);
    integer slot;
    begin
      search = {(WORD_W + 1) {1'b0}};
      for (slot = 0; slot < DEPTH; slot = slot + 1) begin
        if (valid_q[slot] && (set_q[slot] == set)) begin
          search = search | {1'b1, word_q[slot*WORD_W+:WORD_W]};
        end
      end
    end
  endfunction

  always @* begin : lookup
    {lk_hit, lk_word} = search(lk_set);
    {read_hit, read_word} = search(read_set);
  end

  // Count the entries held
  always @* begin : occupancy
    integer slot;
    fill = {CountW{1'b0}};
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      fill = fill + {{(CountW - 1) {1'b0}}, valid_q[slot]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {DEPTH{1'b0}};
    end else begin
      valid_q <= (valid_q & ~drain_slot & ~drop_slot) | push_slot;
    end
  end

  always @(posedge clk) begin : store
    integer slot;
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      if (push_slot[slot]) begin
        set_q[slot] <= push_set;
        word_q[slot*WORD_W+:WORD_W] <= push_word;
      end
    end
  end

  genvar slot_index;
  generate
    for (slot_index = 0; slot_index < DEPTH; slot_index = slot_index + 1) begin : g_slot
      assign entry_set[slot_index*SET_W+:SET_W] = set_q[slot_index];
    end
  endgenerate

  assign entry_valid = valid_q;
  assign count = fill;

endmodule
