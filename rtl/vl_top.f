+incdir+rtl/include
rtl/common/vl_rst_sync.v
rtl/common/vl_ram_1r1w.v
rtl/common/vl_ram_sp.v
rtl/common/vl_cordic_vec.v
rtl/common/vl_cordic_rot.v
rtl/common/vl_proto_rom.v
rtl/common/vl_sincos_rom.v
rtl/common/vl_basis.v
rtl/units/vl_pk.v
rtl/units/vl_cpg.v
rtl/units/vl_fsc_synth.v
rtl/units/vl_fsc.v
rtl/units/vl_act_lim.v
rtl/units/vl_act.v
rtl/units/vl_reg.v
rtl/units/vl_seq.v
rtl/vl_top.v
