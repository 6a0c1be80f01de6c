# ============================================================================
# fv_act.sby : actuator coefficient bank proofs
# ============================================================================
[tasks]
one_bank
write_idle_bank

[options]
mode prove
depth 20

[engines]
smtbmc yices

[script]
one_bank:        read_slang -D FV_ONE_BANK -f fv_act.f --top fv_act
write_idle_bank: read_slang -D FV_WRITE_IDLE_BANK -f fv_act.f --top fv_act
prep -top fv_act

[files]
rtl/include/vl_defs.vh
rtl/include/vl_regmap.vh
rtl/common/vl_cordic_vec.v
rtl/common/vl_cordic_rot.v
rtl/common/vl_basis.v
rtl/units/vl_act_lim.v
rtl/units/vl_act.v
dv/formal/fv_act.sv

[file fv_act.f]
-I .
vl_cordic_vec.v
vl_cordic_rot.v
vl_basis.v
vl_act_lim.v
vl_act.v
fv_act.sv
