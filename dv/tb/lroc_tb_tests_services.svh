// =============================================================================
// lroc_tb_tests_services.svh : lane, service, readback and injection tests
// =============================================================================

// -----------------------------------------------------------------------------
// Registry
// -----------------------------------------------------------------------------
class lroc_tests_services;
  static function lroc_test create(string name);
    case (name)
      default: return null;
    endcase
  endfunction
endclass
