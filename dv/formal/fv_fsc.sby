# ============================================================================
# fv_fsc.sby : pulse bank and weight swap proof
# ============================================================================
[tasks]
commit_swap

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D FV_COMMIT_SWAP -f fv_fsc.f --top fv_fsc
hierarchy -top fv_fsc
# Measurement, evaluation and tap synthesis are cut free. The swap logic
# then meets every decision and tap sequence they could produce.
cutpoint fv_fsc/w:u_fsc.meas_* fv_fsc/w:u_fsc.ctl_* fv_fsc/w:u_fsc.fsc_tap_*
prep -top fv_fsc

[files]
rtl/include/vl_defs.vh
rtl/include/vl_regmap.vh
rtl/include/vl_fsc_ctl_defs.vh
rtl/common/vl_fp_lzc.v
rtl/common/vl_fp_add.v
rtl/common/vl_fp_mul.v
rtl/common/vl_fp_from_int.v
rtl/common/vl_fp_recip.v
rtl/common/vl_fp_rsqrt.v
rtl/common/vl_fsc_corr_rom.v
rtl/common/vl_proto_rom.v
rtl/common/vl_sincos_rom.v
rtl/units/vl_fsc_synth.v
rtl/units/vl_fsc_weight.v
rtl/units/vl_fsc_meas.v
rtl/units/vl_fsc_window.v
rtl/units/vl_fsc_frame.v
rtl/units/vl_fsc_ctl_issue.v
rtl/units/vl_fsc_ctl_fp.v
rtl/units/vl_fsc_ctl.v
rtl/units/vl_fsc.v
dv/formal/fv_fsc.sv

[file fv_fsc.f]
-I .
vl_fp_lzc.v
vl_fp_add.v
vl_fp_mul.v
vl_fp_from_int.v
vl_fp_recip.v
vl_fp_rsqrt.v
vl_fsc_corr_rom.v
vl_proto_rom.v
vl_sincos_rom.v
vl_fsc_synth.v
vl_fsc_weight.v
vl_fsc_meas.v
vl_fsc_window.v
vl_fsc_frame.v
vl_fsc_ctl_issue.v
vl_fsc_ctl_fp.v
vl_fsc_ctl.v
vl_fsc.v
fv_fsc.sv
