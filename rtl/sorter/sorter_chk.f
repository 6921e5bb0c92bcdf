// ---------------------------------------------------------------------------
// sorter_chk.f : sorter checker and its bind
// ---------------------------------------------------------------------------
+incdir+rtl/include
rtl/sorter/tmg_sorter_chk.sv
rtl/sorter/tmg_sorter_bind.sv
