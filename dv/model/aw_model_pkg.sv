// ============================================================================
// aw_model_pkg.sv : Transaction-level reference model of Awasa-ATTN
// ============================================================================

package aw_model_pkg;

  `include "aw_params.vh"
  `include "aw_codes.vh"
  `include "aw_formats.vh"

  `include "aw_model_fp.svh"
  `include "aw_model_mem.svh"
  `include "aw_model_desc.svh"
  `include "aw_model_core.svh"
  `include "aw_model_predict.svh"
  `include "aw_model_check.svh"
  `include "aw_model_merge.svh"
  `include "aw_model_dump.svh"

endpackage
