+incdir+rtl
rtl/lny_pkg.sv
rtl/lny_sync.sv
rtl/lny_rst_sync.sv
rtl/lny_crc16.sv
rtl/lny_fifo.sv
rtl/lny_rr_arb.sv
rtl/lny_ram.sv
rtl/lny_link_pkg.sv
rtl/lny_meso_pad.sv
rtl/lny_meso.sv
rtl/lny_link_rx.sv
rtl/lny_link_tx.sv
rtl/lny_link_train.sv
rtl/lny_link_regs.sv
rtl/lny_link.sv
rtl/lny_in_choice.sv
rtl/lny_in_buffer.sv
rtl/lny_in.sv
rtl/lny_route.sv
rtl/lny_guard.sv
rtl/lny_sw_alloc.sv
rtl/lny_alloc.sv
rtl/lny_xbar.sv
rtl/lny_tdm_rem.sv
rtl/lny_tdm_regs.sv
rtl/lny_tdm_check.sv
rtl/lny_tdm.sv
rtl/lny_switch_regs.sv
rtl/lny_switch.sv
rtl/lny_ni_tags.sv
rtl/lny_ni_order.sv
rtl/lny_ni_req.sv
rtl/lny_ni_rx.sv
rtl/lny_ni_resp.sv
rtl/lny_ni_mgr_rsp.sv
rtl/lny_ni_mgr.sv
rtl/lny_ni_sched.sv
rtl/lny_ni_inject.sv
rtl/lny_ni_regs.sv
rtl/lny_ni.sv
rtl/lny_cfg_answer.sv
rtl/lny_cfg_apb.sv
rtl/lny_cfg_bus.sv
rtl/lny_cfg_global.sv
rtl/lny_cfg_tap.sv
rtl/lny_cfg_tap_core.sv
rtl/lny_cfg_count.sv
rtl/lny_cfg_log.sv
rtl/lny_cfg.sv
rtl/lny_time_regs.sv
rtl/lny_time_sync.sv
rtl/lny_time.sv
rtl/lny_router.sv
rtl/lny_mesh.sv
