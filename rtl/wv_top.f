rtl/wv_pkg.sv
rtl/wv_cal.sv
rtl/wv_cal_div.sv
rtl/wv_bal.sv
rtl/wv_bal_mean.sv
rtl/wv_bal_limit.sv
rtl/wv_phase_pkg.sv
rtl/wv_comb.sv
rtl/wv_comp.sv
rtl/wv_dist.sv
rtl/wv_dist_div.sv
rtl/wv_dist_fine.sv
rtl/wv_dist_phase.sv
rtl/wv_dpwm_stage.sv
rtl/wv_dpwm.sv
rtl/wv_nlt.sv
rtl/wv_pwm_edge_cell.sv
rtl/wv_phase.sv
rtl/wv_prot.sv
rtl/wv_prot_detect.sv
rtl/wv_prot_log.sv
rtl/wv_prot_pins.sv
rtl/wv_prot_seq.sv
rtl/wv_ref.sv
rtl/wv_regs.sv
rtl/wv_regs_cal.sv
rtl/wv_regs_faultlog.sv
rtl/wv_regs_bal.sv
rtl/wv_regs_nlt.sv
rtl/wv_regs_phase.sv
rtl/wv_regs_prot.sv
rtl/wv_reset_ctrl.sv
rtl/wv_reset_sync.sv
rtl/wv_sense.sv
rtl/wv_sense_edges.sv
rtl/wv_sense_isample.sv
rtl/wv_sense_light.sv
rtl/wv_sense_slope.sv
rtl/wv_sense_slow.sv
rtl/wv_sense_vpair.sv
rtl/wv_sense_vsched.sv
rtl/wv_sense_vtrim.sv
rtl/wv_sync_2ff.sv
rtl/wv_telem_mult.sv
rtl/wv_telem_extreme.sv
rtl/wv_telem_avg.sv
rtl/wv_telem_energy.sv
rtl/wv_telem_pg.sv
rtl/wv_regs_telem.sv
rtl/wv_telem.sv
rtl/wv_timebase.sv
rtl/wv_top.sv
