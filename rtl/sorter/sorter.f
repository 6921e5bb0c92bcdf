// ---------------------------------------------------------------------------
// sorter.f : path sorter
// ---------------------------------------------------------------------------
rtl/sorter/tmg_sorter.v
