+incdir+rtl
rtl/ag_pkg.sv
rtl/ag_rst_sync.sv
rtl/ag_ram_1p.sv
rtl/ag_ram_1r1w.sv
rtl/ag_msg_fifo.sv
rtl/ag_axi_track.sv
rtl/ag_axi_sub.sv
rtl/ag_axi_mgr.sv
rtl/ag_time_release.sv
rtl/ag_stream.sv
rtl/ag_coh_class.sv
rtl/ag_proto.sv
rtl/ag_sideband.sv
rtl/ag_regs.sv
rtl/ag_time_count.sv
rtl/ag_time_sync.sv
rtl/ag_time.sv
rtl/ag_scrambler.sv
rtl/ag_lane_tx.sv
rtl/ag_lane_rx.sv
rtl/ag_lane_deskew.sv
rtl/ag_lane_destripe.sv
rtl/ag_lane.sv
rtl/ag_train_sb.sv
rtl/ag_train_map.sv
rtl/ag_train_rtt.sv
rtl/ag_train_err.sv
rtl/ag_train.sv
rtl/ag_crc32_part.sv
rtl/ag_crc32_shift.sv
rtl/ag_flit_pack.sv
rtl/ag_flit_send.sv
rtl/ag_flit_recv.sv
rtl/ag_flit_extract.sv
rtl/ag_replay_rx.sv
rtl/ag_replay.sv
rtl/ag_flit.sv
rtl/ag_rxbuf.sv
rtl/ag_credit_tx.sv
rtl/ag_credit_rx.sv
rtl/ag_wrr.sv
rtl/ag_arb.sv
rtl/ag_det_bound.sv
rtl/ag_top.sv
