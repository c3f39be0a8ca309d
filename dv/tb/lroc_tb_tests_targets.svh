// =============================================================================
// lroc_tb_tests_targets.svh : latency and occupancy target runs
// =============================================================================

// -----------------------------------------------------------------------------
// Registry
// -----------------------------------------------------------------------------
class lroc_tests_targets;
  static function lroc_test create(string name);
    case (name)
      default: return null;
    endcase
  endfunction
endclass
