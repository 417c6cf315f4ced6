  // A completion write answered with DECERR, held until RESTART
  task automatic test_cpl_decerr();
    int region;
    longint failed_entry;
    int entry_offset;
    logic [31:0] prod;
    mem_traffic(0, 75, 1, 20);
    setup_instance(0, 4, 3);
    for (int q = 0; q < 4; q++) enable_ring(0, q, 0);
    prod = abj_model_prod(0);
    entry_offset = 32 * ((int'(prod) + 2) % 16);
    failed_entry = cpl_base[0] + longint'(entry_offset);
    region = abj_mem_add_region(0, failed_entry, failed_entry + 32, RegionWriteResp, RespDecErr);
    for (int k = 0; k < 6; k++) post(0, k % 4, d_quick(new_tag(0), k));
    for (int q = 0; q < 4; q++) doorbell(0, q);
    poll(0, RegStatus, 32'h4, 32'h4, 20_000, "STATUS.CPL_STOPPED");
    wait_cycles(0, 1000);
    rd_check(0, RegCplProd);
    check(abj_model_prod(0) == ((prod + 2) & 'hFFFF), "CPL_PROD moved past the failed entry");
    rd_check(0, RegErrStatus);
    abj_mem_remove_region(region);
    ack(0);
    wr(0, RegCplCtrl, 32'h3);
    wait_done(0, 20_000);
    rd_check(0, RegStatus);
    wr(0, RegErrStatus, 32'h1);
    rd_check(0, RegErrStatus);
    finish_test(2'b01);
  endtask
