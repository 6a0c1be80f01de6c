# ============================================================================
# fv_seq_cnt.sby : event counter proofs at a short width
# ============================================================================
[tasks]
clear_keeps_increment
increment
saturate

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
clear_keeps_increment: read_slang -D FV_CLEAR_KEEPS_INCREMENT -I . vl_fp_lzc.v vl_fp_mul.v vl_fp_add.v vl_seq_adapt.v vl_seq.v fv_seq_cnt.sv --top fv_seq_cnt
increment:             read_slang -D FV_INCREMENT -I . vl_fp_lzc.v vl_fp_mul.v vl_fp_add.v vl_seq_adapt.v vl_seq.v fv_seq_cnt.sv --top fv_seq_cnt
saturate:              read_slang -D FV_SATURATE -I . vl_fp_lzc.v vl_fp_mul.v vl_fp_add.v vl_seq_adapt.v vl_seq.v fv_seq_cnt.sv --top fv_seq_cnt
prep -top fv_seq_cnt

[files]
rtl/include/vl_defs.vh
rtl/include/vl_regmap.vh
rtl/common/vl_fp_lzc.v
rtl/common/vl_fp_mul.v
rtl/common/vl_fp_add.v
rtl/units/vl_seq_adapt.v
rtl/units/vl_seq.v
dv/formal/fv_seq_cnt.sv
