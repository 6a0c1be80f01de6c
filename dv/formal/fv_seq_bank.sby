# ============================================================================
# fv_seq_bank.sby : coefficient bank ownership proof
# ============================================================================
[tasks]
engine_bank

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FV_ENGINE_BANK -I . vl_fp_lzc.v vl_fp_mul.v vl_fp_add.v vl_seq_adapt.v vl_seq.v fv_seq_bank.sv --top fv_seq_bank
prep -top fv_seq_bank

[files]
rtl/include/vl_defs.vh
rtl/include/vl_regmap.vh
rtl/common/vl_fp_lzc.v
rtl/common/vl_fp_mul.v
rtl/common/vl_fp_add.v
rtl/units/vl_seq_adapt.v
rtl/units/vl_seq.v
dv/formal/fv_seq_bank.sv
