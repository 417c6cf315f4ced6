  // DESCRIPTOR FIELD CHECKS
  // Each row names one field of a descriptor that is otherwise legal, the value written there and
  // the completion status. Every value that the descriptor checks refuse gives DESC_ERROR, and
  // the legal values next to each limit are in the table too. No code table is registered while
  // the LDPC rows run, so a legal LDPC descriptor completes with NO_CODE_TABLE and makes no
  // transfer. UNSUPPORTED is reserved and must never appear.
  //
  // The LDPC base is BG1, Z = 64, K' = 1000, one code block (K = 1408, N = 4224, K - 2Z = 1280),
  // or BG2, Z = 32, K' = 200, two code blocks (K = 320, N = 1600, K - 2Z = 256). A row may set
  // K' and NUM_CB as well, so that the other checks still pass. The TURBO base is K = 40, one
  // iteration, CRC24A. Address rows write bits 63 to 48 of the field.
  typedef struct {
    int    opcode;
    string field;
    int    value;
    int    status;
    bit    bg2;
    int    kprime;  // 0 keeps the base
    int    num_cb;
  } check_row_t;

  localparam int CheckRows = 157;

  check_row_t check_rows[CheckRows] = '{
    // opcode
    '{OpLdpc, "OPCODE", 0, StDescError, 0, 0, 0},
    '{OpLdpc, "OPCODE", 4, StDescError, 0, 0, 0},
    '{OpLdpc, "OPCODE", 'h7F, StDescError, 0, 0, 0},
    '{OpLdpc, "OPCODE", 'h81, StDescError, 0, 0, 0},
    '{OpLdpc, "OPCODE", 'h82, StDescError, 0, 0, 0},
    '{OpLdpc, "OPCODE", 'h83, StDescError, 0, 0, 0},
    '{OpLdpc, "OPCODE", 'hFF, StDescError, 0, 0, 0},
    // LDPC lifting size
    '{OpLdpc, "Z", 0, StDescError, 0, 8, 0},
    '{OpLdpc, "Z", 1, StDescError, 0, 16, 0},
    '{OpLdpc, "Z", 2, StNoCodeTable, 0, 8, 0},
    '{OpLdpc, "Z", 15, StNoCodeTable, 0, 40, 0},
    '{OpLdpc, "Z", 17, StDescError, 0, 40, 0},
    '{OpLdpc, "Z", 19, StDescError, 0, 40, 0},
    '{OpLdpc, "Z", 33, StDescError, 0, 72, 0},
    '{OpLdpc, "Z", 100, StDescError, 0, 208, 0},
    '{OpLdpc, "Z", 352, StNoCodeTable, 0, 1000, 0},
    '{OpLdpc, "Z", 384, StNoCodeTable, 0, 1000, 0},
    '{OpLdpc, "Z", 385, StDescError, 0, 1000, 0},
    '{OpLdpc, "Z", 416, StDescError, 0, 1000, 0},
    '{OpLdpc, "Z", 511, StDescError, 0, 1032, 0},
    '{OpLdpc, "Z", 17, StDescError, 1, 40, 1},
    '{OpLdpc, "Z", 385, StDescError, 1, 1000, 1},
    // modulation order
    '{OpLdpc, "QM", 0, StDescError, 0, 0, 0},
    '{OpLdpc, "QM", 1, StNoCodeTable, 0, 0, 0},
    '{OpLdpc, "QM", 3, StDescError, 0, 0, 0},
    '{OpLdpc, "QM", 4, StNoCodeTable, 0, 0, 0},
    '{OpLdpc, "QM", 5, StDescError, 0, 0, 0},
    '{OpLdpc, "QM", 6, StNoCodeTable, 0, 0, 0},
    '{OpLdpc, "QM", 7, StDescError, 0, 0, 0},
    '{OpLdpc, "QM", 8, StNoCodeTable, 0, 0, 0},
    '{OpLdpc, "QM", 9, StDescError, 0, 0, 0},
    '{OpLdpc, "QM", 10, StDescError, 0, 0, 0},
    '{OpLdpc, "QM", 12, StDescError, 0, 0, 0},
    '{OpLdpc, "QM", 15, StDescError, 0, 0, 0},
    // iterations, code blocks, HARQ
    '{OpLdpc, "MAXIT", 0, StDescError, 0, 0, 0},
    '{OpLdpc, "MAXIT", 1, StNoCodeTable, 0, 0, 0},
    '{OpLdpc, "MAXIT", 31, StNoCodeTable, 0, 0, 0},
    '{OpLdpc, "MAXIT", 0, StDescError, 1, 0, 0},
    '{OpLdpc, "NUM_CB", 0, StDescError, 0, 0, 0},
    '{OpLdpc, "NUM_CB", 0, StDescError, 1, 0, 0},
    '{OpLdpc, "NUM_CB", 255, StNoCodeTable, 0, 0, 0},
    '{OpLdpc, "HARQ", 1, StNoCodeTable, 0, 0, 0},
    '{OpLdpc, "HARQ", 2, StNoCodeTable, 0, 0, 0},
    '{OpLdpc, "HARQ", 3, StDescError, 0, 0, 0},
    '{OpLdpc, "HARQ", 3, StDescError, 1, 0, 0},
    // K' against 2Z + 1 and K, with eight code blocks where one alone is no whole byte
    '{OpLdpc, "KPRIME", 128, StDescError, 0, 0, 8},
    '{OpLdpc, "KPRIME", 129, StNoCodeTable, 0, 0, 8},
    '{OpLdpc, "KPRIME", 1408, StNoCodeTable, 0, 0, 0},
    '{OpLdpc, "KPRIME", 1409, StDescError, 0, 0, 8},
    '{OpLdpc, "KPRIME", 16383, StDescError, 0, 0, 8},
    '{OpLdpc, "KPRIME", 0, StDescError, 0, 0, 8},
    '{OpLdpc, "KPRIME", 64, StDescError, 1, 0, 8},
    '{OpLdpc, "KPRIME", 65, StNoCodeTable, 1, 0, 8},
    '{OpLdpc, "KPRIME", 320, StNoCodeTable, 1, 0, 1},
    '{OpLdpc, "KPRIME", 321, StDescError, 1, 0, 8},
    // circular buffer length
    '{OpLdpc, "NCB", 1, StDescError, 0, 0, 0},
    '{OpLdpc, "NCB", 1279, StDescError, 0, 0, 0},
    '{OpLdpc, "NCB", 1280, StNoCodeTable, 0, 0, 0},
    '{OpLdpc, "NCB", 4224, StNoCodeTable, 0, 0, 0},
    '{OpLdpc, "NCB", 4225, StDescError, 0, 0, 0},
    '{OpLdpc, "NCB", 65535, StDescError, 0, 0, 0},
    '{OpLdpc, "NCB", 255, StDescError, 1, 0, 0},
    '{OpLdpc, "NCB", 256, StNoCodeTable, 1, 0, 0},
    '{OpLdpc, "NCB", 1600, StNoCodeTable, 1, 0, 0},
    '{OpLdpc, "NCB", 1601, StDescError, 1, 0, 0},
    // decoded rows
    '{OpLdpc, "LAYERS", 1, StDescError, 0, 0, 0},
    '{OpLdpc, "LAYERS", 3, StDescError, 0, 0, 0},
    '{OpLdpc, "LAYERS", 4, StNoCodeTable, 0, 0, 0},
    '{OpLdpc, "LAYERS", 46, StNoCodeTable, 0, 0, 0},
    '{OpLdpc, "LAYERS", 47, StDescError, 0, 0, 0},
    '{OpLdpc, "LAYERS", 255, StDescError, 0, 0, 0},
    '{OpLdpc, "LAYERS", 2, StDescError, 1, 0, 0},
    '{OpLdpc, "LAYERS", 42, StNoCodeTable, 1, 0, 0},
    '{OpLdpc, "LAYERS", 43, StDescError, 1, 0, 0},
    // whole bytes of output, C (K' - L_CB) with L_CB = 24 for C > 1
    '{OpLdpc, "KPRIME", 1001, StDescError, 0, 0, 1},
    '{OpLdpc, "KPRIME", 1004, StDescError, 0, 0, 1},
    '{OpLdpc, "KPRIME", 1002, StDescError, 0, 0, 2},
    '{OpLdpc, "KPRIME", 1004, StNoCodeTable, 0, 0, 2},
    '{OpLdpc, "KPRIME", 1001, StNoCodeTable, 0, 0, 8},
    '{OpLdpc, "KPRIME", 204, StDescError, 1, 0, 1},
    '{OpLdpc, "KPRIME", 204, StNoCodeTable, 1, 0, 2},
    // K' of L_CB = 24 or less with more than one code block, which only the lifting sizes with
    // 2Z + 1 <= 24 allow, and the legal values next to it. These rows set Z, K' and NUM_CB, and
    // only the test desc_kprime_lcb runs them. Where C (K' - L_CB) is 0 or a negative multiple
    // of 8, the K' limit alone refuses the row. K' = 25 with two code blocks is no whole byte, and
    // K' = 28 is the nearest legal value.
    '{OpLdpc, "Z_KPRIME", 11, StDescError, 0, 24, 2},
    '{OpLdpc, "Z_KPRIME", 11, StDescError, 0, 23, 8},
    '{OpLdpc, "Z_KPRIME", 8, StDescError, 0, 24, 2},
    '{OpLdpc, "Z_KPRIME", 8, StDescError, 0, 24, 255},
    '{OpLdpc, "Z_KPRIME", 8, StDescError, 0, 20, 2},
    '{OpLdpc, "Z_KPRIME", 7, StDescError, 0, 16, 4},
    '{OpLdpc, "Z_KPRIME", 2, StDescError, 0, 24, 2},
    '{OpLdpc, "Z_KPRIME", 2, StDescError, 0, 8, 2},
    '{OpLdpc, "Z_KPRIME", 2, StDescError, 0, 5, 2},
    '{OpLdpc, "Z_KPRIME", 4, StDescError, 1, 24, 2},
    '{OpLdpc, "Z_KPRIME", 3, StDescError, 1, 24, 2},
    '{OpLdpc, "Z_KPRIME", 10, StDescError, 1, 24, 4},
    '{OpLdpc, "Z_KPRIME", 2, StDescError, 1, 20, 2},
    '{OpLdpc, "Z_KPRIME", 8, StDescError, 0, 25, 2},
    '{OpLdpc, "Z_KPRIME", 12, StDescError, 0, 25, 2},
    '{OpLdpc, "Z_KPRIME", 8, StNoCodeTable, 0, 24, 1},
    '{OpLdpc, "Z_KPRIME", 11, StNoCodeTable, 0, 24, 1},
    '{OpLdpc, "Z_KPRIME", 2, StNoCodeTable, 1, 16, 1},
    '{OpLdpc, "Z_KPRIME", 8, StNoCodeTable, 0, 28, 2},
    '{OpLdpc, "Z_KPRIME", 2, StNoCodeTable, 0, 28, 2},
    '{OpLdpc, "Z_KPRIME", 4, StNoCodeTable, 1, 28, 2},
    '{OpLdpc, "Z_KPRIME", 8, StNoCodeTable, 0, 25, 8},
    '{OpLdpc, "Z_KPRIME", 12, StNoCodeTable, 0, 25, 8},
    '{OpLdpc, "Z_KPRIME", 11, StNoCodeTable, 0, 32, 2},
    // address fields
    '{OpLdpc, "IN_ADDR", 'h0001, StDescError, 0, 0, 0},
    '{OpLdpc, "IN_ADDR", 'h8000, StDescError, 0, 0, 0},
    '{OpLdpc, "OUT_ADDR", 'h0001, StDescError, 0, 0, 0},
    '{OpLdpc, "OUT_ADDR", 'h8000, StDescError, 0, 0, 0},
    '{OpLdpc, "HARQ_RD_ADDR", 'h0001, StDescError, 0, 0, 0},
    '{OpLdpc, "HARQ_RD_ADDR", 'h8000, StDescError, 0, 0, 0},
    '{OpLdpc, "HARQ_WR_ADDR", 'h0001, StDescError, 0, 0, 0},
    '{OpLdpc, "HARQ_WR_ADDR", 'h8000, StDescError, 0, 0, 0},
    '{OpLdpc, "CB_ADDR", 'h0001, StDescError, 0, 0, 0},
    '{OpLdpc, "CB_ADDR", 'h8000, StDescError, 0, 0, 0},
    '{OpLdpc, "ORDER_ADDR", 'h0001, StDescError, 0, 0, 0},
    '{OpLdpc, "ORDER_ADDR", 'h8000, StDescError, 0, 0, 0},
    '{OpLdpc, "ORDER_ADDR", 'h0100, StDescError, 1, 0, 0},
    // reserved bits are ignored
    '{OpLdpc, "WORD0", 'hF800_0000, StNoCodeTable, 0, 0, 0},
    '{OpLdpc, "WORD2", 'hC000_FE00, StNoCodeTable, 0, 0, 0},
    // TURBO block size, iterations, CRC selection
    '{OpTurbo, "OPCODE", 'h82, StDescError, 0, 0, 0},
    '{OpTurbo, "K", 0, StDescError, 0, 0, 0},
    '{OpTurbo, "K", 32, StDescError, 0, 0, 0},
    '{OpTurbo, "K", 39, StDescError, 0, 0, 0},
    '{OpTurbo, "K", 41, StDescError, 0, 0, 0},
    '{OpTurbo, "K", 44, StDescError, 0, 0, 0},
    '{OpTurbo, "K", 520, StDescError, 0, 0, 0},
    '{OpTurbo, "K", 1040, StDescError, 0, 0, 0},
    '{OpTurbo, "K", 2080, StDescError, 0, 0, 0},
    '{OpTurbo, "K", 6145, StDescError, 0, 0, 0},
    '{OpTurbo, "K", 6208, StDescError, 0, 0, 0},
    '{OpTurbo, "K", 8191, StDescError, 0, 0, 0},
    '{OpTurbo, "MAXIT", 0, StDescError, 0, 0, 0},
    '{OpTurbo, "CRC_SEL", 3, StDescError, 0, 0, 0},
    '{OpTurbo, "IN_ADDR", 'h0001, StDescError, 0, 0, 0},
    '{OpTurbo, "IN_ADDR", 'h8000, StDescError, 0, 0, 0},
    '{OpTurbo, "OUT_ADDR", 'h0001, StDescError, 0, 0, 0},
    '{OpTurbo, "OUT_ADDR", 'h8000, StDescError, 0, 0, 0},
    '{OpTurbo, "K", 40, StOk, 0, 0, 0},
    '{OpTurbo, "K", 512, StOk, 0, 0, 0},
    '{OpTurbo, "K", 528, StOk, 0, 0, 0},
    '{OpTurbo, "K", 1024, StOk, 0, 0, 0},
    '{OpTurbo, "K", 1056, StOk, 0, 0, 0},
    '{OpTurbo, "K", 2048, StOk, 0, 0, 0},
    '{OpTurbo, "K", 2112, StOk, 0, 0, 0},
    '{OpTurbo, "K", 6144, StOk, 0, 0, 0},
    '{OpTurbo, "MAXIT", 31, StOk, 0, 0, 0},
    '{OpTurbo, "CRC_SEL", 0, StOk, 0, 0, 0},
    '{OpTurbo, "CRC_SEL", 2, StOk, 0, 0, 0},
    '{OpTurbo, "WORD0", 'hF000_FF00, StOk, 0, 0, 0},
    '{OpTurbo, "SPARE_ADDR", 'hFFFF, StOk, 0, 0, 0},
    // CODE_LOAD, with good headers for both graphs
    '{OpCodeLoad, "OPCODE", 'h83, StDescError, 0, 0, 0},
    '{OpCodeLoad, "TABLE_ADDR", 'h0001, StDescError, 0, 0, 0},
    '{OpCodeLoad, "TABLE_ADDR", 'h8000, StDescError, 1, 0, 0},
    '{OpCodeLoad, "TABLE_ADDR", 'hFFFF, StDescError, 0, 0, 0},
    '{OpCodeLoad, "WORD0", 'hFFFF_FE00, StOk, 0, 0, 0},
    '{OpCodeLoad, "SPARE_ADDR", 'hFFFF, StOk, 1, 0, 0}
  };

  // Rows run in three groups: every row that makes no data transfer, then the TURBO rows that
  // decode, then the CODE_LOAD rows that register a table.
  function automatic int check_group(check_row_t row);
    if (row.status == StOk) return row.opcode == OpTurbo ? 1 : 2;
    return 0;
  endfunction

  function automatic desc_t check_desc(check_row_t row, int tag);
    desc_t d;
    int v = row.value;
    if (row.opcode == OpTurbo) begin
      d = d_turbo(tag, row.field == "K" ? v : 40, row.field == "MAXIT" ? v : 1, row.field == "CRC_SEL" ? v : 1);
    end else if (row.opcode == OpCodeLoad) begin
      d = d_code_load(row.bg2, tag, table_addr(0, int'(row.bg2)));
    end else begin
      int z = row.bg2 ? 32 : 64;
      int kprime = row.kprime != 0 ? row.kprime : (row.bg2 ? 200 : 1000);
      int num_cb = row.num_cb != 0 ? row.num_cb : (row.bg2 ? 2 : 1);
      int qm = 2, maxit = 8, harq = 0, ncb = 0, layers = 0;
      case (row.field)
        "Z", "Z_KPRIME": z = v;
        "QM": qm = v;
        "MAXIT": maxit = v;
        "NUM_CB": num_cb = v;
        "HARQ": harq = v;
        "KPRIME": kprime = v;
        "NCB": ncb = v;
        "LAYERS": layers = v;
        default: ;
      endcase
      d = d_ldpc(row.bg2, tag, z, kprime, num_cb, qm, maxit, harq, ncb, layers);
    end
    case (row.field)
      "OPCODE": d[7:0] = 8'(v);
      "WORD0": d[31:0] |= 32'(v);
      "WORD2": d[95:64] |= 32'(v);
      "IN_ADDR", "TABLE_ADDR": d[128+48+:16] = 16'(v);
      "OUT_ADDR": d[192+48+:16] = 16'(v);
      "HARQ_RD_ADDR": d[256+48+:16] = 16'(v);
      "HARQ_WR_ADDR": d[320+48+:16] = 16'(v);
      "CB_ADDR": d[384+48+:16] = 16'(v);
      "ORDER_ADDR": d[448+48+:16] = 16'(v);
      // bytes 0x18 to 0x3F of a CODE_LOAD and 0x20 to 0x3F of a TURBO descriptor hold no field
      "SPARE_ADDR": begin
        if (row.opcode == OpCodeLoad) d[192+48+:16] = 16'(v);
        for (int b = 'h20; b < 'h40; b += 8) d[8*b+48+:16] = 16'(v);
      end
      default: ;
    endcase
    return d;
  endfunction

  // The rows of the K' limit of several code blocks run in their own test
  function automatic bit lcb_row(check_row_t row);
    return row.field == "Z_KPRIME";
  endfunction

  task automatic run_check_group(int group, bit lcb);
    int posted = 0;
    int expected[9] = '{default: 0};
    int start_count[9];
    int q = 0;
    for (int st = 0; st < 9; st++) start_count[st] = abj_model_status_count(0, st);
    snapshot_ids(0);
    for (int n = 0; n < CheckRows; n++) begin
      check_row_t row = check_rows[n];
      int slot = sw_head[0][q] % ring_entries(ring_log2[0][q]);
      longint slot_addr = ring_base[0][q] + 64 * slot;
      int model;
      if (check_group(row) != group || lcb_row(row) != lcb) continue;
      post(0, q, check_desc(row, new_tag(0)));
      model = abj_model_desc_check(slot_addr);
      check((model == StDescError) == (row.status == StDescError),
            $sformatf("row %0d (opcode %0d %s = 0x%0h): the model's field check gives %s, the table %s", n, row.opcode,
                      row.field, row.value, status_name(model), status_name(row.status)));
      expected[row.status]++;
      posted++;
      q = (q + 1) % 4;
      if (posted % 32 == 0) begin
        for (int r = 0; r < 4; r++) doorbell(0, r);
        wait_done(0, 200_000);
      end
    end
    for (int r = 0; r < 4; r++) doorbell(0, r);
    wait_done(0, 400_000);
    for (int st = 0; st < 9; st++)
      check(abj_model_status_count(0, st) - start_count[st] == expected[st],
            $sformatf("group %0d: %0d completions with %s, the table gives %0d", group,
                      abj_model_status_count(0, st) - start_count[st], status_name(st), expected[st]));
    if (group == 0) begin
      for (int id = 1; id < 16; id++)
        if (id != IdCpl)
          check(reads_since(0, id) == 0 && writes_since(0, id) == 0,
                $sformatf("%0d reads and %0d writes with ID %0d for descriptors that make no transfer",
                          reads_since(0, id), writes_since(0, id), id));
    end
    $display("descriptor checks: group %0d, %0d rows", group, posted);
  endtask

  // ORDER TABLES
  // Checked after the job starts and before any LLR is read. The edge array of BG1 at Z = 64 is
  // read from the registered table. A repeated edge leaves another one missing.
  typedef enum int {
    OrderReversed,
    OrderRepeated,
    OrderPastEnd,
    OrderOutsideRows,
    OrderReversedLayers,
    OrderSplitRow,     // the last edge of the first row placed behind the second row
    OrderSplitEnd,     // the first edge of the first row placed at the end of the list
    OrderSplitLayers   // OrderSplitRow over four decoded rows
  } order_kind_e;

  function automatic bit order_bad(order_kind_e kind);
    return kind != OrderReversed && kind != OrderReversedLayers;
  endfunction

  // Reads with the table ID that touch the code-block table of the order checks' jobs. An order
  // table that fails its checks leaves the job nothing to read but the code and order tables.
  longint cb_table_lo = 0;
  longint cb_table_hi = 0;
  int     cb_table_reads = 0;

  always @(posedge clk)
    if (rst_n[0] && axi_req[0].ar_valid && axi_rsp[0].ar_ready && axi_req[0].ar.id == 4'(IdTable) &&
        longint'(axi_req[0].ar.addr) < cb_table_hi &&
        (longint'(axi_req[0].ar.addr) & ~longint'(31)) + 32 * (longint'(axi_req[0].ar.len) + 1) > cb_table_lo)
      cb_table_reads++;

  task automatic write_order(longint addr, order_kind_e kind, output int layers);
    int edge_row[316];
    int list[$];
    longint base = table_addr(0, 0) + 32 + 4 * 316 * longint'(abj_model_ldpc_set_index(64));
    int rows;
    int first_row = 0, second_row = 0, moved;
    layers = kind == OrderOutsideRows || kind == OrderReversedLayers || kind == OrderSplitLayers ? 4 : 0;
    rows = layers != 0 ? layers : 46;
    for (int e = 0; e < 316; e++) edge_row[e] = abj_mem_read32(base + 4 * e) >>> 24 & 'h3F;
    for (int row = rows - 1; row >= 0; row--)
      for (int e = 0; e < 316; e++)
        if (edge_row[e] == row) list.push_back(e);
    for (int e = 0; e < 316; e++) begin
      if (edge_row[e] == rows - 1) first_row++;
      if (edge_row[e] == rows - 2) second_row++;
    end
    case (kind)
      // Rows a, b, a: no edge repeated or missing, only the first row split
      OrderSplitRow, OrderSplitLayers: begin
        moved = list[first_row-1];
        list.delete(first_row - 1);
        list.insert(first_row + second_row - 1, moved);
      end
      OrderSplitEnd: begin
        moved = list[0];
        list.delete(0);
        list.push_back(moved);
      end
      OrderRepeated: list[1] = list[0];
      OrderPastEnd: list[1] = 316;
      OrderOutsideRows:
        for (int e = 0; e < 316; e++)
          if (edge_row[e] == rows) begin
            list[list.size()-1] = e;
            break;
          end
      default: ;
    endcase
    foreach (list[i]) begin
      abj_mem_write8(addr + 2 * i, list[i] & 'hFF);
      abj_mem_write8(addr + 2 * i + 1, list[i] >> 8);
    end
  endtask

  // A bad order table leaves the job no transfer but the descriptor fetch, the code and order
  // table reads and the completion: no other ID and no read of the code-block table.
  task automatic run_order_checks();
    order_kind_e kinds[8] = '{OrderRepeated, OrderPastEnd, OrderOutsideRows, OrderReversed, OrderReversedLayers,
                              OrderSplitRow, OrderSplitEnd, OrderSplitLayers};
    int errors_before = abj_model_status_count(0, StDescError);
    int ok_before = abj_model_status_count(0, StOk);
    int bad = 0;
    foreach (kinds[k]) begin
      longint order_addr = table_base[0] + 64'h0010_0000 + 64'h1000 * k + 2;
      int layers;
      int errors_job = abj_model_status_count(0, StDescError);
      desc_t d;
      write_order(order_addr, kinds[k], layers);
      d = d_ldpc_good(1'b0, new_tag(0), 0, 8, 1, layers);
      d[448+:64] = order_addr;
      cb_table_lo = d[384+:64];
      cb_table_hi = cb_table_lo + 16;
      cb_table_reads = 0;
      snapshot_ids(0);
      post(0, k % 4, d);
      doorbell(0, k % 4);
      wait_done(0, 200_000);
      if (order_bad(kinds[k])) begin
        bad++;
        check(abj_model_status_count(0, StDescError) - errors_job == 1,
              $sformatf("order table %s: the job did not complete with DESC_ERROR", kinds[k].name()));
        check(cb_table_reads == 0, $sformatf("order table %s: %0d reads of the code-block table", kinds[k].name(),
                                             cb_table_reads));
        for (int id = IdLlr; id < 16; id++)
          if (id != IdCpl)
            check(reads_since(0, id) == 0 && writes_since(0, id) == 0,
                  $sformatf("order table %s: %0d reads and %0d writes with ID %0d", kinds[k].name(),
                            reads_since(0, id), writes_since(0, id), id));
      end
    end
    check(abj_model_status_count(0, StDescError) - errors_before == bad, "DESC_ERROR count of the bad order tables");
    check(abj_model_status_count(0, StOk) - ok_before == 2, "OK count of the good order tables");
    cb_table_hi = 0;
  endtask

  // Legal descriptors next to the K' limit of several code blocks decode once the code tables are
  // registered, and the model checks every byte they write. Each job has its own code-block table
  // with E = 120 per block and its own output.
  task automatic run_small_kprime_jobs();
    int  zs[4]      = '{8, 12, 4, 8};
    int  kprimes[4] = '{28, 25, 28, 24};
    int  blocks[4]  = '{2, 8, 2, 1};
    bit  graphs[4]  = '{1'b0, 1'b0, 1'b1, 1'b0};
    int  ok_before = abj_model_status_count(0, StOk);
    int  decoded_before = abj_model_ldpc_decoded(0);
    for (int k = 0; k < 4; k++) begin
      longint area = ldpc_area(graphs[k]);
      longint cb_addr = area + 64'h0090_0004 + 64'h1000 * k;
      desc_t d = d_ldpc(graphs[k], new_tag(0), zs[k], kprimes[k], blocks[k], 2, 8, 0, 0, 0);
      for (int r = 0; r < blocks[k]; r++) abj_mem_write32(cb_addr + 16 * r, 120);
      d[192+:64] = area + 64'h0094_0001 + 64'h1000 * k;
      d[384+:64] = cb_addr;
      post(0, k % 4, d);
      doorbell(0, k % 4);
      wait_done(0, 200_000);
    end
    check(abj_model_status_count(0, StOk) - ok_before == 4,
          $sformatf("%0d of the 4 jobs next to the K' limit completed OK", abj_model_status_count(0, StOk) - ok_before));
    check(abj_model_ldpc_decoded(0) - decoded_before == 4,
          $sformatf("%0d of the 4 jobs next to the K' limit decoded", abj_model_ldpc_decoded(0) - decoded_before));
  endtask

  task automatic test_desc_fields();
    mem_traffic(0, 80, 1, 20);
    setup_instance(0, 6, 3);
    for (int q = 0; q < 4; q++) enable_ring(0, q, 0);
    write_table(table_addr(0, 0), 1'b0, 0);
    write_table(table_addr(0, 1), 1'b1, 0);
    for (int group = 0; group < 3; group++) run_check_group(group, 1'b0);
    check(abj_model_status_count(0, StUnsupported) == 0, "UNSUPPORTED completions");
    rd_check(0, RegStatus);
    run_order_checks();
    run_small_kprime_jobs();
    rd_check(0, RegErrStatus);
    finish_test(2'b01);
  endtask

  // K' OF L_CB OR LESS WITH SEVERAL CODE BLOCKS
  // The rows of the table first, with no code table registered: each illegal row completes
  // DESC_ERROR with no transfer but the fetch and the completion, each legal one NO_CODE_TABLE.
  // Then both code tables are registered. The legal descriptors next to the limit decode, and
  // illegal ones with a code-block table of E = 120 per block must still complete DESC_ERROR with
  // no other transfer. A job that writes no completion stops the test, since the ones behind it
  // would wait for it.
  task automatic test_desc_kprime_lcb();
    int  zs[4]      = '{8, 8, 11, 4};
    int  kprimes[4] = '{24, 20, 24, 24};
    int  blocks[4]  = '{2, 2, 2, 2};
    bit  graphs[4]  = '{1'b0, 1'b0, 1'b0, 1'b1};
    int  errors_before;
    mem_traffic(0, 80, 1, 20);
    setup_instance(0, 6, 3);
    for (int q = 0; q < 4; q++) enable_ring(0, q, 0);
    write_table(table_addr(0, 0), 1'b0, 0);
    write_table(table_addr(0, 1), 1'b1, 0);
    run_check_group(0, 1'b1);
    for (int bg2 = 0; bg2 < 2; bg2++) post(0, 0, d_code_load(bit'(bg2), new_tag(0), table_addr(0, bg2)));
    doorbell(0, 0);
    wait_done(0, 50_000);
    rd_check(0, RegStatus);
    run_small_kprime_jobs();
    errors_before = abj_model_status_count(0, StDescError);
    for (int k = 0; k < 4; k++) begin
      longint area = ldpc_area(graphs[k]);
      longint cb_addr = area + 64'h0098_0004 + 64'h1000 * k;
      desc_t d = d_ldpc(graphs[k], new_tag(0), zs[k], kprimes[k], blocks[k], 2, 8, 0, 0, 0);
      for (int r = 0; r < blocks[k]; r++) abj_mem_write32(cb_addr + 16 * r, 120);
      d[192+:64] = area + 64'h009C_0001 + 64'h1000 * k;
      d[384+:64] = cb_addr;
      snapshot_ids(0);
      post(0, k % 4, d);
      doorbell(0, k % 4);
      wait_done(0, 100_000);
      for (int id = 1; id < 16; id++)
        if (id != IdCpl)
          check(reads_since(0, id) == 0 && writes_since(0, id) == 0,
                $sformatf("Z %0d K' %0d with %0d code blocks and the code tables registered: %0d reads and %0d writes with ID %0d",
                          zs[k], kprimes[k], blocks[k], reads_since(0, id), writes_since(0, id), id));
      if (abj_model_pending(0) != 0) begin
        fail($sformatf("Z %0d K' %0d with %0d code blocks (tag 0x%08h) wrote no completion, the test stops here", zs[k],
                       kprimes[k], blocks[k], d[63:32]));
        break;
      end
    end
    check(abj_model_status_count(0, StDescError) - errors_before == 4,
          $sformatf("%0d of the 4 descriptors with K' <= L_CB completed DESC_ERROR with the code tables registered",
                    abj_model_status_count(0, StDescError) - errors_before));
    check(abj_model_status_count(0, StUnsupported) == 0, "UNSUPPORTED completions");
    rd_check(0, RegErrStatus);
    finish_test(2'b01);
  endtask
