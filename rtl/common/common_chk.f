// ---------------------------------------------------------------------------
// common_chk.f : checkers of the common modules and their binds
// ---------------------------------------------------------------------------
+incdir+rtl/include
rtl/common/tmg_ram_sp_chk.sv
rtl/common/tmg_ram_1r1w_chk.sv
rtl/common/tmg_fifo_chk.sv
rtl/common/tmg_secded_enc_chk.sv
rtl/common/tmg_secded_dec_chk.sv
rtl/common/tmg_stream_arb_chk.sv
rtl/common/tmg_common_bind.sv
