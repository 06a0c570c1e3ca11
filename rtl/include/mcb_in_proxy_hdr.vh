// Inbound proxy response header

  // RSP or DAT header to a requester
  function automatic [127:0] response_hdr(input [4:0] opcode, input err, input [1:0] state,
                                          input [9:0] txnid, input [9:0] dbid);
    begin
      response_hdr = 128'd0;
      response_hdr[MCB_HDR_OP_LSB+:MCB_LOP_W] = opcode;
      response_hdr[MCB_HDR_ERR_BIT] = err;
      response_hdr[MCB_HDR_STATE_LSB+:MCB_STATE_W] = state;
      response_hdr[MCB_HDR_SRC_LSB+:MCB_SOCKET_W] = cfg_socket_id;
      response_hdr[MCB_HDR_TXNID_LSB+:MCB_TXNID_W] = txnid;
      response_hdr[MCB_HDR_DBID_LSB+:MCB_TXNID_W] = dbid;
    end
  endfunction
