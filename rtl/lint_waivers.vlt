// =============================================================================
// lint_waivers.vlt : lint waivers and build settings for Verilator
// =============================================================================
`verilator_config

// -----------------------------------------------------------------------------
// Build settings
// -----------------------------------------------------------------------------
// The matrix holds 12,288 regions in 32 columns. Keeping both modules out of
// line lets Verilator build each one once, so the full-size model stays small.
no_inline -module "lroc_region"
no_inline -module "lroc_ccol"

// Each core column costs about a minute and 0.8 GB of verilation, because every
// region instance is worked through. With --hierarchical each core column is
// verilated once instead. Builds without that option ignore this line.
hier_block -module "lroc_ccol"

// -----------------------------------------------------------------------------
// Waivers
// -----------------------------------------------------------------------------
// Each waiver names one rule and one file (and a match or line where it can)
// and has the reason on the line above it.
