// =============================================================================
// lroc_tb_tests_readout.svh : windows, read requests, busy and timeout tests
// =============================================================================

// -----------------------------------------------------------------------------
// Registry
// -----------------------------------------------------------------------------
class lroc_tests_readout;
  static function lroc_test create(string name);
    case (name)
      default: return null;
    endcase
  endfunction
endclass
