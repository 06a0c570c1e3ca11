rtl/common/mcb_reset_sync.v
rtl/common/mcb_ram_sp.v
rtl/common/mcb_fifo.v
rtl/common/mcb_skid.v
rtl/common/mcb_slot.v
rtl/common/mcb_rr_arb.v
rtl/common/mcb_rr_pick.v
rtl/common/mcb_rr_merge.v
rtl/common/mcb_decode.v
rtl/common/mcb_onehot_mux.v
rtl/common/mcb_crc32.v
rtl/common/mcb_crc32_slots.v
rtl/common/mcb_crc32_ctrl.v
rtl/link/mcb_link_tx_order.v
rtl/link/mcb_link_tx_queue.v
rtl/link/mcb_link_tx_credit.v
rtl/link/mcb_link_tx_pack.v
rtl/link/mcb_link_tx_replay.v
rtl/link/mcb_link_tx.v
rtl/link/mcb_link_rx_state.v
rtl/link/mcb_link_rx_unpack.v
rtl/link/mcb_link_rx_buffer.v
rtl/link/mcb_link_rx.v
rtl/link/mcb_link.v
rtl/fabric/mcb_fabric_decode.v
rtl/fabric/mcb_fabric_error.v
rtl/fabric/mcb_fabric_die_in.v
rtl/fabric/mcb_fabric_die_out.v
rtl/fabric/mcb_fabric_port.v
rtl/fabric/mcb_csr.v
rtl/tracker/mcb_out_tracker_rsnp_state.v
rtl/tracker/mcb_out_tracker_rsnp.v
rtl/tracker/mcb_out_tracker_wb.v
rtl/tracker/mcb_out_tracker_comp.v
rtl/tracker/mcb_out_tracker_issue.v
rtl/tracker/mcb_out_tracker_wait.v
rtl/tracker/mcb_out_tracker.v
rtl/proxy/mcb_in_proxy_accept.v
rtl/proxy/mcb_in_proxy_cam.v
rtl/proxy/mcb_in_proxy_data.v
rtl/proxy/mcb_in_proxy_fields.v
rtl/proxy/mcb_in_proxy_free.v
rtl/proxy/mcb_in_proxy_grant.v
rtl/proxy/mcb_in_proxy_issue.v
rtl/proxy/mcb_in_proxy_remote.v
rtl/proxy/mcb_in_proxy_report.v
rtl/proxy/mcb_in_proxy_state.v
rtl/proxy/mcb_in_proxy.v
rtl/filter/mcb_filter_marks.v
rtl/filter/mcb_filter_plru.v
rtl/filter/mcb_filter_rmw.v
rtl/filter/mcb_filter_wbuf.v
rtl/filter/mcb_filter_bank.v
rtl/filter/mcb_filter.v
rtl/filter/mcb_filter_top.v
rtl/snoop/mcb_snoop_engine_table.v
rtl/snoop/mcb_snoop_engine_answer.v
rtl/snoop/mcb_snoop_engine.v
rtl/mcb_bridge_rx_route.v
rtl/mcb_bridge_tx_route.v
rtl/mcb_bridge_events.v
rtl/mcb_bridge.v
rtl/mcb_bridge_4s.v
