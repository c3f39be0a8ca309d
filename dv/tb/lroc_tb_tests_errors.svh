// =============================================================================
// lroc_tb_tests_errors.svh : error, resync, clear and reset tests
// =============================================================================

// -----------------------------------------------------------------------------
// Registry
// -----------------------------------------------------------------------------
class lroc_tests_errors;
  static function lroc_test create(string name);
    case (name)
      default: return null;
    endcase
  endfunction
endclass
