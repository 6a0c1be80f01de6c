+incdir+rtl/include
rtl/common/vl_rst_sync.v
rtl/common/vl_ram_1r1w.v
rtl/common/vl_ram_sp.v
rtl/common/vl_ram_rows.v
rtl/common/vl_cordic_vec.v
rtl/common/vl_cordic_rot.v
rtl/common/vl_proto_rom.v
rtl/common/vl_sincos_rom.v
rtl/common/vl_basis.v
rtl/common/vl_fp_lzc.v
rtl/common/vl_fp_add.v
rtl/common/vl_fp_mul.v
rtl/common/vl_fp_from_int.v
rtl/common/vl_fp_to_int.v
rtl/common/vl_fp_recip.v
rtl/common/vl_fp_rsqrt.v
rtl/common/vl_fsc_corr_rom.v
rtl/units/vl_pk.v
rtl/units/vl_cpg.v
rtl/units/vl_fsc_synth.v
rtl/units/vl_fsc_weight.v
rtl/units/vl_fsc_meas.v
rtl/units/vl_fsc_window.v
rtl/units/vl_fsc_frame.v
rtl/units/vl_fsc_ctl_issue.v
rtl/units/vl_fsc_ctl_fp.v
rtl/units/vl_fsc_ctl.v
rtl/units/vl_fsc.v
rtl/units/vl_act_lim.v
rtl/units/vl_act.v
rtl/units/vl_cap_acc.v
rtl/units/vl_cap_prog.v
rtl/units/vl_cap_calc.v
rtl/units/vl_cap_corr.v
rtl/units/vl_cap_div.v
rtl/units/vl_cap_err.v
rtl/units/vl_cap_farrow.v
rtl/units/vl_cap_xsum.v
rtl/units/vl_cap_rec.v
rtl/units/vl_cap.v
rtl/units/vl_nwt_solve_dp.v
rtl/units/vl_nwt_solve_seq.v
rtl/units/vl_nwt_solve.v
rtl/units/vl_nwt_gram.v
rtl/units/vl_nwt.v
rtl/units/vl_reg.v
rtl/units/vl_seq_adapt.v
rtl/units/vl_seq.v
rtl/vl_top.v
