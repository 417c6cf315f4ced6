package abj_dpi_pkg;

  // SHARED MEMORY
  import "DPI-C" function void abj_mem_init(input int seed);
  import "DPI-C" function void abj_mem_write8(input longint addr, input int data);
  import "DPI-C" function int abj_mem_read8(input longint addr);
  import "DPI-C" function void abj_mem_write32(input longint addr, input int data);
  import "DPI-C" function int abj_mem_read32(input longint addr);
  import "DPI-C" function void abj_mem_fill(input longint addr, input int len, input int data);
  import "DPI-C" function int abj_mem_load(input string path, input longint addr);
  import "DPI-C" function int abj_mem_add_region(input int port, input longint lo, input longint hi,
                                                 input int kind, input int value);
  import "DPI-C" function void abj_mem_remove_region(input int id);
  import "DPI-C" function void abj_mem_clear_regions();
  import "DPI-C" function int abj_mem_region_value(input int port, input longint beat_addr, input int kind);
  import "DPI-C" function int unsigned abj_rand(input int stream);

  // REFERENCE MODEL
  import "DPI-C" function void abj_model_reset(input int inst);
  import "DPI-C" function int abj_model_reg_write(input int inst, input int addr, input int data, input int strb);
  import "DPI-C" function int abj_model_reg_read(input int inst, input int addr, output int value, output int mask);
  import "DPI-C" function void abj_model_fetch_beat(input int inst, input longint beat_addr, input int resp,
                                                    input longint cycle);
  import "DPI-C" function int abj_model_cpl_write(input int inst, input longint addr, input int resp,
                                                  input longint aw_cycle);
  import "DPI-C" function void abj_model_expect_status(input int inst, input int ring, input int index,
                                                       input int status);
  import "DPI-C" function void abj_model_set_order_check(input int inst, input int on);
  import "DPI-C" function int abj_model_pending(input int inst);
  import "DPI-C" function int abj_model_pending_queue(input int inst, input int ring);
  import "DPI-C" function int abj_model_completed(input int inst);
  import "DPI-C" function int abj_model_status_count(input int inst, input int status);
  import "DPI-C" function int abj_model_ambiguous(input int inst);
  import "DPI-C" function int abj_model_order_checked(input int inst);
  import "DPI-C" function int abj_model_errors();
  import "DPI-C" function int abj_model_prod(input int inst);
  import "DPI-C" function int abj_model_ldpc_decoded(input int inst);
  import "DPI-C" function int abj_model_turbo_decoded(input int inst);
  import "DPI-C" function void abj_model_drain_timeout(input int inst);
  import "DPI-C" function void abj_model_set_verbose(input int on);

  // REGION KINDS
  localparam int RegionReadResp   = 0;
  localparam int RegionWriteResp  = 1;
  localparam int RegionReadDelay  = 2;
  localparam int RegionWriteDelay = 3;

endpackage
