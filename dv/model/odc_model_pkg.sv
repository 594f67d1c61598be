// Otley-DC reference model

package odc_model_pkg;

  import odc_pkg::*;

  // ID version and magic number of the register map
  localparam logic [7:0] SPEC_VERSION = 8'h13;
  localparam logic [7:0] SPEC_ID_MAGIC = 8'hDC;

  `include "odc_latch_model.svh"
  `include "odc_servo_model.svh"
  `include "odc_ring_model.svh"
  `include "odc_ptp_model.svh"
  `include "odc_time_model.svh"
  `include "odc_frame_model.svh"
  `include "odc_sync_model.svh"

endpackage
