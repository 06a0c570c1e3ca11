// Outbound tracker link header

  // Header of a message the tracker sends
  function automatic [MCB_SLOT_W-1:0] tracker_hdr(
      input [MCB_LOP_W-1:0] opcode, input [MCB_STATE_W-1:0] state, input dirty, input fwd,
      input [MCB_SOCKET_W-1:0] src, input [MCB_TXNID_W-1:0] txnid,
      input [MCB_LINE_ADDR_W-1:0] line);
    begin
      tracker_hdr = {MCB_SLOT_W{1'b0}};
      tracker_hdr[MCB_HDR_OP_LSB+:MCB_LOP_W] = opcode;
      tracker_hdr[MCB_HDR_STATE_LSB+:MCB_STATE_W] = state;
      tracker_hdr[MCB_HDR_DIRTY_BIT] = dirty;
      tracker_hdr[MCB_HDR_FWD_BIT] = fwd;
      tracker_hdr[MCB_HDR_SRC_LSB+:MCB_SOCKET_W] = src;
      tracker_hdr[MCB_HDR_TXNID_LSB+:MCB_TXNID_W] = txnid;
      tracker_hdr[MCB_HDR_ADDR_LSB+MCB_LINE_OFFSET_W+:MCB_LINE_ADDR_W] = line;
    end
  endfunction

  // Link facing a socket
  function automatic [1:0] socket_link;
    input [1:0] socket;
    input [1:0] own;
    begin
      socket_link = (socket < own) ? socket : socket - 2'd1;
    end
  endfunction
