rtl/common/mcb_reset_sync.v
rtl/common/mcb_ram_sp.v
rtl/common/mcb_fifo.v
rtl/common/mcb_skid.v
rtl/common/mcb_rr_arb.v
rtl/common/mcb_crc32.v
rtl/common/mcb_crc32_slots.v
rtl/common/mcb_crc32_ctrl.v
rtl/link/mcb_link_tx_queue.v
rtl/link/mcb_link_tx_credit.v
rtl/link/mcb_link_tx_pack.v
rtl/link/mcb_link_tx_replay.v
rtl/link/mcb_link_tx.v
rtl/link/mcb_link_rx_state.v
rtl/link/mcb_link_rx_unpack.v
rtl/link/mcb_link_rx_buffer.v
rtl/link/mcb_link_rx.v
rtl/fabric/mcb_fabric_decode.v
rtl/fabric/mcb_fabric_error.v
rtl/fabric/mcb_fabric_port.v
rtl/fabric/mcb_csr.v
