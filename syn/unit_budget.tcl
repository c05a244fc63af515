# Kept by hand
# Maximum delay of each unit port bit as a fraction of the period, for the
# ports with a bit that differs from 0.30. A port with several delays has a
# list of first bit, last bit and delay for each range of bits.
set unit_budget {
  wv_bal {
    bal_comp_hold  0.55
    bal_dist_trim  0.80
    bal_dpwm_cut   0.80
    bal_prot_limit 0.80
    bal_regs_irq   {0 0 0.55 1 1 0.80}
    regs_bal_bus   {0 5 0.55 6 32 0.80 33 42 0.30 43 61 0.55 62 99 0.30}
  }
  wv_cal {
    cal_reject_event 0.80
    cal_status       {0 63 0.80 64 64 0.55}
    cal_stop_event   0.80
  }
  wv_comb {
    comb_dist_ctok    0.80
    dist_comb_residue 0.55
    run               0.55
  }
  wv_comp {
    comp_comb_utok      0.80
    dist_comp_saturated 0.55
    phase_comp_light    0.55
    sense_comp_vtok     {0 42 0.30 43 43 0.80 44 46 0.30}
  }
  wv_dist {
    dist_comb_residue   0.55
    dist_comp_saturated 0.55
    dist_dpwm_forced    0.80
    dist_dpwm_plan      {0 170 0.80 171 182 0.30 183 185 0.80 186 195 0.30 196 196 0.80}
    dist_residue_error  0.80
    dist_residue_errors 0.80
    dpwm_dist_high      0.80
    nlt_dist_force_off  0.55
    nlt_dist_force_on   0.55
  }
  wv_dpwm {
    dpwm_guard_corrections 0.55
    dpwm_late_plans        0.80
    dpwm_prot_safe         0.80
    dpwm_rst_safe          0.80
    dpwm_sense_active      0.80
    dpwm_sense_last_ontime 0.80
    dpwm_sense_last_shaped 0.80
    dpwm_sense_on_edge     {0 0 0.80 1 7 0.30}
    dpwm_sense_pending     0.80
    nlt_dpwm_force_off     0.55
    nlt_dpwm_force_on      0.55
    phase_dpwm_diode       0.55
    prot_dpwm_block        0.55
    prot_dpwm_stop         0.55
    rst_req                0.55
  }
  wv_nlt {
    nlt_active           0.80
    nlt_bal_hold         0.80
    nlt_force_off        0.55
    nlt_force_on         0.55
    nlt_irq_set          0.80
    nlt_lockout          0.80
    nlt_over_events      0.80
    nlt_phase_undershoot 0.80
    nlt_timeouts         0.80
    nlt_under_events     0.80
  }
  wv_phase {
    nlt_force_on        0.55
    phase_adds          0.80
    phase_comp_entry    0.80
    phase_comp_light    0.55
    phase_comp_resume   0.80
    phase_count         0.55
    phase_diode         0.55
    phase_diode_entries 0.80
    phase_follow        0.55
    phase_irq_count     0.80
    phase_irq_diode     0.55
    phase_level         0.80
    phase_restart       0.80
    phase_restart_count 0.80
    phase_restarts      0.80
    phase_sheds         0.80
    phase_target        0.80
    sense_total_current 0.55
  }
  wv_prot {
    prot_dpwm_block          0.55
    prot_dpwm_low            0.80
    prot_dpwm_stop           0.55
    prot_ref_rest            0.80
    prot_regs_irq            {0 1 0.55 2 3 0.80 4 5 0.55 6 7 0.80}
    prot_stop                0.55
    prot_telem_fault         0.80
    ref_prot_ramp_down       0.55
    regs_ext_bus             {0 5 0.55 6 32 0.80 33 42 0.30 43 67 0.55 68 99 0.30}
    sense_prot_total_current 0.55
  }
  wv_ref {
    ref_comb_start           0.80
    ref_comb_start_value     0.80
    ref_comp_preset          0.80
    ref_comp_preset_value    0.80
    ref_comp_reference       0.80
    ref_prot_ramp_down       0.55
    ref_ramping              0.55
    ref_settled              0.80
    ref_soft_start           0.80
    ref_switching            0.80
    ref_target_clamped       0.80
    rst_req                  0.55
    run                      0.55
    sense_ref_current        0.55
    sense_ref_current_update 0.80
  }
  wv_regs {
    ext_regs_irq_set {0 4 0.30 5 6 0.55 7 7 0.30 8 9 0.55 10 11 0.30 12 13 0.55 14 21 0.30
                      22 23 0.55}
    observe          {0 23 0.30 24 63 0.55 64 115 0.30}
    regs_apply_req   0.80
    regs_cfg         0.80
    regs_ext_bus     {0 5 0.55 6 32 0.30 33 42 0.80 43 43 0.55 44 85 0.80 86 91 0.30
                      92 98 0.80 99 99 0.30}
    regs_ext_rsp     {0 31 0.80 32 32 0.30 33 62 0.80 63 66 0.30 67 101 0.80 102 102 0.30
                      103 171 0.80 172 172 0.30 173 241 0.80 242 242 0.30 243 244 0.80
                      245 279 0.30}
    status           {0 15 0.30 16 31 0.55 32 114 0.30}
  }
  wv_regs_cal {
    cal_status   {0 63 0.30 64 64 0.55}
    regs_cal_cfg 0.80
    regs_ext_bus {0 5 0.55 6 32 0.80 33 42 0.30 43 43 0.55 44 99 0.30}
  }
  wv_regs_nlt {
    nlt_over_active  0.55
    nlt_under_active 0.55
    regs_ext_bus     {0 5 0.55 6 32 0.80 33 42 0.30 43 49 0.55 50 99 0.30}
    regs_nlt_cfg     0.80
  }
  wv_regs_phase {
    cfg_phase             0.80
    phase_status          {0 116 0.30 117 117 0.55 118 125 0.30}
    regs_ext_bus          {0 5 0.55 6 32 0.80 33 42 0.30 43 55 0.55 56 99 0.30}
    regs_sense_diode_drop 0.80
  }
  wv_reset_ctrl {
    core_rst_n 0.80
    rst_req    0.55
  }
  wv_sense {
    cfg                  {0 1375 0.30 1376 1384 0.55}
    learn_freeze         0.55
    phase_sense_diode    0.55
    phase_sense_follow   0.55
    run                  0.55
    sense_comp_vtok      0.80
    sense_epoch          0.80
    sense_fault          0.80
    sense_i_unblanked    0.80
    sense_light_current  0.80
    sense_phase_current  0.80
    sense_tb_apply_arm   0.80
    sense_tb_apply_count 0.80
    sense_tb_apply_full  0.80
    sense_temp           0.80
    sense_total_current  0.55
    sense_v_missed       0.80
    sense_v_unblanked    0.80
    sense_v_unexpected   0.80
    sense_vin            0.80
    tb_edges_count_next  0.80
    tb_edges_row_next    0.80
  }
  wv_telem {
    regs_ext_bus               {0 5 0.55 6 32 0.80 33 42 0.30 43 79 0.55 80 99 0.30}
    sense_telem_current        0.55
    sense_telem_current_update 0.80
    telem_regs_irq             {0 5 0.80 6 7 0.55}
  }
  wv_timebase {
    count           0.55
    enable          0.55
    tb_apply_done   0.80
    tb_count        0.80
    tb_count_copy   0.80
    tb_period       0.80
    tb_period_start 0.80
    tb_ready        0.55
    tb_starts       0.80
    tb_sub_start    0.80
    tb_subcycle     0.80
    tb_tick         0.80
  }
}
