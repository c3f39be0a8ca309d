// =============================================================================
// lroc_layout.f : layout build, lroc_top with two core columns
// =============================================================================
-f rtl/lroc_chip.f
-GN_COL=2
