+incdir+rtl/include
rtl/ag_sync.v
rtl/ag_rst_sync.v
rtl/ag_apb_bridge.v
rtl/ag_regs_bank.v
rtl/ag_regs_status.v
rtl/ag_regs_qual.v
rtl/ag_regs_snap.v
rtl/ag_regs_access.v
rtl/ag_regs.v
rtl/ag_interp_table.v
rtl/ag_interp_nco.v
rtl/ag_interp_lane.v
rtl/ag_interp_regroup.v
rtl/ag_interp.v
rtl/ag_cond_capture.v
rtl/ag_cond_dc.v
rtl/ag_cond_asym.v
rtl/ag_cond_defect.v
rtl/ag_cond.v
rtl/ag_tr_prefilter.v
rtl/ag_tr_phase.v
rtl/ag_tr_runs.v
rtl/ag_tr_score.v
rtl/ag_tr_window.v
rtl/ag_tr_sync.v
rtl/ag_tr_loop.v
rtl/ag_tr.v
rtl/ag_bundle_fifo.v
rtl/ag_eq_line.v
rtl/ag_eq_grad.v
rtl/ag_eq_lms.v
rtl/ag_eq_fir.v
rtl/ag_eq.v
rtl/ag_lvl_adapt.v
rtl/ag_lvl.v
rtl/ag_vit_bmu.v
rtl/ag_vit_acs.v
rtl/ag_vit_best.v
rtl/ag_vit_guard.v
rtl/ag_vit.v
rtl/ag_out.v
rtl/ag_prml_top.v
