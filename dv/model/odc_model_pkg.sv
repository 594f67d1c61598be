// Otley-DC reference model

package odc_model_pkg;

  import odc_pkg::*;

  `include "odc_latch_model.svh"
  `include "odc_servo_model.svh"
  `include "odc_time_model.svh"
  `include "odc_frame_model.svh"
  `include "odc_sync_model.svh"

endpackage
