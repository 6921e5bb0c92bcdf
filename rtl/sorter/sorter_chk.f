// ---------------------------------------------------------------------------
// sorter_chk.f : sorter checker and its bind
// ---------------------------------------------------------------------------
rtl/sorter/tmg_sorter_chk.sv
rtl/sorter/tmg_sorter_bind.sv
