// ============================================================================
// sal_model_pkg.sv: bit-exact transaction model of one channel
// ============================================================================

package sal_model_pkg;

  import sal_pkg::*;

  `include "sal_model_math.svh"
  `include "sal_fe_model.svh"
  `include "sal_engine_model.svh"
  `include "sal_chan_model.svh"

endpackage
