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
                                                  input longint aw_cycle, input longint b_cycle);
  import "DPI-C" function void abj_model_expect_status(input int inst, input int ring, input int index,
                                                       input int status);
  import "DPI-C" function int abj_model_desc_check(input longint addr);
  import "DPI-C" function void abj_model_set_order_check(input int inst, input int on);
  import "DPI-C" function void abj_model_job_start(input int inst, input int ring, input int index,
                                                   input longint cycle);
  import "DPI-C" function int abj_model_pending(input int inst);
  import "DPI-C" function int abj_model_pending_queue(input int inst, input int ring);
  import "DPI-C" function int abj_model_completed(input int inst);
  import "DPI-C" function int abj_model_status_count(input int inst, input int status);
  import "DPI-C" function int abj_model_ambiguous(input int inst);
  import "DPI-C" function int abj_model_order_checked(input int inst);
  import "DPI-C" function int abj_model_passed(input int inst);
  import "DPI-C" function int abj_model_errors();
  import "DPI-C" function int abj_model_prod(input int inst);
  import "DPI-C" function int abj_model_ldpc_decoded(input int inst);
  import "DPI-C" function int abj_model_turbo_decoded(input int inst);
  import "DPI-C" function int abj_model_enc_encoded(input int inst);
  import "DPI-C" function void abj_model_drain_timeout(input int inst);
  import "DPI-C" function void abj_model_set_verbose(input int on);

  // LDPC JOB MODEL
  import "DPI-C" function chandle abj_model_ldpc_dpi_new();
  import "DPI-C" function void abj_model_ldpc_dpi_free(input chandle state);
  import "DPI-C" function int abj_model_ldpc_job_dpi(input chandle state, input byte desc[64], input int ring,
                                                     input int index, output byte entry[32]);
  import "DPI-C" function int abj_model_ldpc_expected_count(input chandle state);
  import "DPI-C" function longint abj_model_ldpc_expected_addr(input chandle state, input int i);
  import "DPI-C" function int abj_model_ldpc_expected_data(input chandle state, input int i);
  import "DPI-C" function int abj_model_ldpc_chunks_dpi(input int z, output int chunks, output int lanes,
                                                        output int m);
  import "DPI-C" function int abj_model_ldpc_set_index(input int z);

  // LDPC_ENC JOB MODEL
  // Array sizes of abj_model_enc.h. The model refuses a job whose payload or codeword is larger.
  localparam int EncPayloadBytes = 8448;
  localparam int EncTableBytes   = 10144;
  localparam int EncOutBytes     = 32768;

  import "DPI-C" function int abj_model_enc_job_dpi(input byte desc[64], input byte payload[EncPayloadBytes],
                                                    input byte code_table[EncTableBytes], input int table_len,
                                                    output byte out[EncOutBytes]);
  import "DPI-C" function int abj_model_enc_sizes_dpi(input byte desc[64], output int payload_bytes,
                                                      output int out_bytes);

  // TURBO JOB MODEL AND INPUTS
  import "DPI-C" function int abj_model_turbo_qpp_dpi(input int k, output int f1, output int f2);
  import "DPI-C" function int abj_model_turbo_job_dpi(input byte desc[64], input int ring, input int index,
                                                      output byte entry[32], output int out_len,
                                                      output longint out_addr, output byte out_bytes[768]);
  import "DPI-C" function int abj_turbo_block(input int k, input int f1, input int f2, input int crc_sel,
                                              input int seed, input int snr_centi_db, input longint addr,
                                              input longint sent_addr);

  // REGION KINDS
  localparam int RegionReadResp   = 0;
  localparam int RegionWriteResp  = 1;
  localparam int RegionReadDelay  = 2;
  localparam int RegionWriteDelay = 3;

endpackage
