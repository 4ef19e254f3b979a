+incdir+rtl
rtl/shn_pkg.sv
rtl/shn_secded_pkg.sv
rtl/shn_trk_pkg.sv
rtl/shn_slc_data_pkg.sv
rtl/shn_age_matrix.sv
rtl/shn_atomic_alu.sv
rtl/shn_atomics.sv
rtl/shn_bi_turn.sv
rtl/shn_cfg_regs.sv
rtl/shn_clk_gate.sv
rtl/shn_data_buf.sv
rtl/shn_fifo.sv
rtl/shn_hazard_cam.sv
rtl/shn_lb_pool.sv
rtl/shn_link_catch.sv
rtl/shn_link_rx.sv
rtl/shn_link_tx.sv
rtl/shn_link_watch.sv
rtl/shn_mem_rd_arb.sv
rtl/shn_mem_pick.sv
rtl/shn_mem_wdat.sv
rtl/shn_mem_if.sv
rtl/shn_mem_map.sv
rtl/shn_mem_map_pick.sv
rtl/shn_mem_req_tx.sv
rtl/shn_partition.sv
rtl/shn_pipe_commit.sv
rtl/shn_pipe_decide.sv
rtl/shn_poc_arb.sv
rtl/shn_poc_issue.sv
rtl/shn_poc_mux_arb.sv
rtl/shn_poc_queue.sv
rtl/shn_power_ctrl.sv
rtl/shn_ram_1r1w.sv
rtl/shn_ram_sp.sv
rtl/shn_req_ingress.sv
rtl/shn_retry_table.sv
rtl/shn_rr_arb.sv
rtl/shn_rr_arb_yield.sv
rtl/shn_rrip_victim.sv
rtl/shn_rsp_arb.sv
rtl/shn_rst_sync.sv
rtl/shn_scrubber.sv
rtl/shn_set_ctrl.sv
rtl/shn_set_rd_mux.sv
rtl/shn_set_array.sv
rtl/shn_set_bank.sv
rtl/shn_slc_data.sv
rtl/shn_slc_data_err.sv
rtl/shn_slc_hit_path.sv
rtl/shn_slc_lb_engine.sv
rtl/shn_slc_rd_pipe.sv
rtl/shn_snoop_engine.sv
rtl/shn_sf_lookup.sv
rtl/shn_snoop_filter.sv
rtl/shn_sync.sv
rtl/shn_tag_compare.sv
rtl/shn_tag_pipe.sv
rtl/shn_trk_plan.sv
rtl/shn_trk_done.sv
rtl/shn_trk_steps.sv
rtl/shn_trk_place.sv
rtl/shn_trk_entry.sv
rtl/shn_wbq.sv
rtl/shn_hnf_top.sv
