# ============================================================================
# fv_cfr.sby : peak allocation and pulse generator proofs
# ============================================================================
[tasks]
served_once
start_free
pulse_one_bank

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
served_once:    read_slang -D FV_SERVED_ONCE -f fv_cfr.f --top fv_cfr
start_free:     read_slang -D FV_START_FREE -f fv_cfr.f --top fv_cfr
pulse_one_bank: read_slang -D FV_PULSE_ONE_BANK -f fv_cfr.f --top fv_cfr
hierarchy -top fv_cfr
# The qualification is cut free, so every pattern of qualified peaks and
# context banks is tried whatever the samples are.
cutpoint fv_cfr/w:u_pk.pk_qual_s29 fv_cfr/w:u_pk.pk_bank_s29
prep -top fv_cfr

[files]
rtl/include/vl_defs.vh
rtl/include/vl_regmap.vh
rtl/common/vl_cordic_vec.v
rtl/common/vl_cordic_rot.v
rtl/common/vl_ram_1r1w.v
rtl/models/fakeregfile_128x64.v
rtl/units/vl_pk.v
rtl/units/vl_cpg.v
dv/formal/fv_cfr.sv

[file fv_cfr.f]
-I .
vl_cordic_vec.v
vl_cordic_rot.v
vl_ram_1r1w.v
fakeregfile_128x64.v
vl_pk.v
vl_cpg.v
fv_cfr.sv
