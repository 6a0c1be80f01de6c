# ============================================================================
# fv_reg_seq.sby : APB, shadow bank and commit proofs
# ============================================================================
[tasks]
apb_complete
shadow_refused
commit_apply
commit_progress

[options]
mode prove
commit_progress: depth 3

[engines]
~commit_progress: abc pdr
commit_progress: smtbmc yices

[script]
apb_complete:    read_slang -D FV_APB_COMPLETE -f fv_reg_seq.f --top fv_reg_seq
shadow_refused:  read_slang -D FV_SHADOW_REFUSED -f fv_reg_seq.f --top fv_reg_seq
commit_apply:    read_slang -D FV_COMMIT_APPLY -f fv_reg_seq.f --top fv_reg_seq
commit_progress: read_slang -D FV_COMMIT_PROGRESS -f fv_reg_seq.f --top fv_reg_seq
prep -top fv_reg_seq

[files]
rtl/include/vl_defs.vh
rtl/include/vl_regmap.vh
rtl/common/vl_fp_lzc.v
rtl/common/vl_fp_mul.v
rtl/common/vl_fp_add.v
rtl/units/vl_seq_adapt.v
rtl/units/vl_seq.v
rtl/units/vl_reg.v
dv/formal/fv_reg_seq.sv

[file fv_reg_seq.f]
-I .
vl_fp_lzc.v
vl_fp_mul.v
vl_fp_add.v
vl_seq_adapt.v
vl_seq.v
vl_reg.v
fv_reg_seq.sv
