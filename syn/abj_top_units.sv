// Binds every unit of abj_top at its parameter defaults, as each unit is laid out alone.
config abj_top_units;
  design work.abj_top;
  default liblist work;

  // UNITS
  // The top passes each unit its own defaults. The empty lists drop those values, because a
  // black box takes no type parameter (axi_req_t and axil_req_t of abj_dma and abj_regs).
  instance abj_top.u_regs use work.abj_regs #();
  instance abj_top.u_queue use work.abj_queue #();
  instance abj_top.u_dispatch use work.abj_dispatch #();
  instance abj_top.u_dma use work.abj_dma #();
  instance abj_top.u_turbo use work.abj_turbo_core #();
  instance abj_top.u_ldpc.u_ctrl use work.abj_cb_ctrl #();
  instance abj_top.u_ldpc.u_core use work.abj_ldpc_core #();
  instance abj_top.u_enc use work.abj_ldpc_enc #();
  instance abj_top.u_glue use work.abj_glue #();
  instance abj_top.u_rst_sync use work.abj_rst_sync #();
endconfig
