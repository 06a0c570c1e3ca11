// Inbound proxy index functions

  // CA-B txnid: the entry, plus 128 for a victim WriteBack
  function automatic [9:0] entry_txnid(input victim, input [IndexW-1:0] index);
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the low seven bits are kept
    reg [IndexW+6:0] wide;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      wide = {7'd0, index};
      entry_txnid = {2'b00, victim, wide[6:0]};
    end
  endfunction

  // Presence bit of a link
  function automatic [PRESENCE_W-1:0] link_bit(input [1:0] link);
    integer k;
    begin
      link_bit = {PRESENCE_W{1'b0}};
      for (k = 0; k < PRESENCE_W; k = k + 1) begin
        if (link == k[1:0]) begin
          link_bit[k] = 1'b1;
        end
      end
    end
  endfunction
