// Checks that flops loaded without a qualifier are known wherever their consumer takes them.
package abj_xcheck_pkg;

  typedef enum int {
    RrBeat,
    RrHead,
    RrPass,
    DmaPop,
    DmaBurst,
    DmaFlush,
    TurboSiso,
    TurboPass,
    TurboRead,
    LaneSign,
    SignWrite,
    Checks
  } check_e;

  // Cycles with the qualifier asserted, and cycles with it deasserted and the value unknown,
  // summed over instances
  longint unsigned fired[Checks];
  longint unsigned held_off[Checks];
  bit reported;

  function automatic void note(input check_e check, input bit hit, input bit unknown);
    if (hit) fired[check]++;
    else if (unknown) held_off[check]++;
  endfunction

  function automatic string label(input check_e check);
    case (check)
      RrBeat:    return "rate recovery lane modes at a taken beat";
      RrHead:    return "rate recovery input head while the FIFO holds a beat";
      RrPass:    return "rate recovery segment reach at a pass beat";
      DmaPop:    return "DMA list head at a read buffer pop";
      DmaBurst:  return "DMA record head at a selected burst beat";
      DmaFlush:  return "DMA record head at a selected flush";
      TurboSiso: return "turbo SISO inputs at in_valid";
      TurboPass: return "turbo interleaved Ls at its write";
      TurboRead: return "turbo column and extrinsic rows at a read";
      LaneSign:  return "check-node lane sign at a core edge";
      SignWrite: return "sign memory data at a write";
      default:   return "unnamed";
    endcase
  endfunction

endpackage

// RATE RECOVERY INPUT
// The lane modes follow qm_q, which is loaded only with a code block, so they are unknown from
// reset to the first block. A beat is taken only once a request of the block is out. The modes
// are checked themselves, because in the RTL an if on an unknown mode takes its else branch and
// leaves the beat's counts known.
module abj_rr_input_xcheck
  import abj_rr_pkg::*;
(
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                take_i,
    input logic                                drain_i,
    input logic [                         6:0] mode_i,
    input logic [Slots-1:0][CountBits-1:0]     entry_count_i,
    input logic                                entry_last_i,
    input logic                                head_valid_i,
    input head_t                               head_i
);

  logic write;

  assign write = take_i && !drain_i;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      abj_xcheck_pkg::note(abj_xcheck_pkg::RrBeat, write, $isunknown(mode_i));
      abj_xcheck_pkg::note(abj_xcheck_pkg::RrHead, head_valid_i, $isunknown(head_i));
    end
  end

  // verilator lint_off SYNCASYNCNET
  lane_modes_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write |-> !$isunknown(mode_i))
  else $error("abj_rr_input: lane modes unknown at a taken beat");

  entry_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write |-> !$isunknown({entry_count_i, entry_last_i}))
  else $error("abj_rr_input: counts or last flag of a taken beat unknown");

  head_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_valid_i |-> !$isunknown(head_i))
  else $error("abj_rr_input: head counts unknown while the FIFO holds a beat");
  // verilator lint_on SYNCASYNCNET

endmodule

// RATE RECOVERY PASS LOOP
// need_q (the head count that reaches the segment end) reloads from the setup outputs in every
// idle cycle. It, used_q and the head counts are read only in a cycle of pass_fire.
module abj_rr_pass_xcheck
  import abj_rr_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             pass_fire_i,
    input logic [Slots-1:0] active_i,
    input left_t            need_i      [Slots],
    input count_t           used_i      [Slots],
    input head_t            head_i
);

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int s = 0; s < Slots; s++) begin
        abj_xcheck_pkg::note(abj_xcheck_pkg::RrPass, pass_fire_i && active_i[s],
                             $isunknown({need_i[s], used_i[s], head_i.count[s]}));
      end
    end
  end

  // verilator lint_off SYNCASYNCNET
  last_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_fire_i |-> !$isunknown(head_i.last))
  else $error("abj_rr_pass: last flag of the head unknown while the pass takes it");

  for (genvar s = 0; s < Slots; s++) begin : g_stream
    stream_known_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass_fire_i && active_i[s] |-> !$isunknown({need_i[s], used_i[s], head_i.count[s]}))
    else $error("abj_rr_pass: segment reach, used or head count of stream %0d unknown", s);
  end
  // verilator lint_on SYNCASYNCNET

endmodule

// DMA READ BUFFER LISTS
// A client's list head follows next_q on a pop, and the link behind the last beat is never
// written, so the head is unknown while the list is empty. The pop slot addresses the read
// buffer and frees its slot.
module abj_dma_rd_xcheck #(
    parameter int unsigned             Clients  = 10,
    parameter logic        [Clients-1:0] Enabled  = '1,
    parameter int unsigned             SlotBits = 5
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              pop_valid_i,
    input logic [Clients-1:0]                pop_hit_i,
    input logic [Clients-1:0]                landed_i,
    input logic [Clients-1:0][SlotBits-1:0]  head_i,
    input logic [SlotBits-1:0]               pop_slot_i
);

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int c = 0; c < Clients; c++) begin
        if (Enabled[c]) begin
          abj_xcheck_pkg::note(abj_xcheck_pkg::DmaPop, pop_valid_i && pop_hit_i[c],
                               $isunknown(head_i[c]));
        end
      end
    end
  end

  // verilator lint_off SYNCASYNCNET
  pop_slot_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop_valid_i |-> !$isunknown({pop_hit_i, pop_slot_i}))
  else $error("abj_dma_rd: read buffer pop with an unknown slot");

  for (genvar c = 0; c < Clients; c++) begin : g_client
    pop_landed_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop_valid_i && pop_hit_i[c] |-> landed_i[c] && !$isunknown(head_i[c]))
    else $error("abj_dma_rd: client %0d popped with an empty list or an unknown head", c);
  end
  // verilator lint_on SYNCASYNCNET

endmodule

// DMA READ RECORD HEAD
// A client's head record register reloads from its push input whenever it is free, so it is
// unknown while no record waits. The select reads it only for a candidate with a valid head
// or a pending flush, and a flush takes none of the record's fields.
module abj_dma_rd_out_xcheck #(
    parameter int unsigned Clients     = 10,
    parameter int unsigned RecordBits  = 16,
    parameter int unsigned OffsetBits  = 5
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [Clients-1:0]                 record_empty_i,
    input logic [Clients-1:0][RecordBits-1:0] record_head_i,
    input logic                  sel_valid_i,
    input logic                  sel_flush_i,
    input logic [Clients-1:0]    sel_grant_i,
    input logic [RecordBits-1:0] sel_record_i,
    input logic [Clients-1:0]    pop_hit_i,
    input logic [Clients-1:0]    record_pop_i,
    input logic                  sel_emit_i,
    input logic [OffsetBits:0]   sel_bytes_i,
    input logic                  sel_out_last_i,
    input logic                  s1_valid_i,
    input logic                  s1_flush_i,
    input logic [OffsetBits-1:0] s1_offset_i,
    input logic                  s1_killed_i,
    input logic                  s1_load_i
);

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int c = 0; c < Clients; c++) begin
        abj_xcheck_pkg::note(abj_xcheck_pkg::DmaBurst, sel_valid_i && !sel_flush_i && sel_grant_i[c],
                             record_empty_i[c] && $isunknown(record_head_i[c]));
      end
      abj_xcheck_pkg::note(abj_xcheck_pkg::DmaFlush, sel_valid_i && sel_flush_i, 1'b0);
    end
  end

  // verilator lint_off SYNCASYNCNET
  select_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sel_valid_i |-> !$isunknown({sel_grant_i, pop_hit_i, record_pop_i, sel_emit_i, sel_bytes_i,
                                 sel_out_last_i}))
  else $error("abj_dma_rd_out: selected beat with an unknown decision");

  for (genvar c = 0; c < Clients; c++) begin : g_client
    head_known_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !record_empty_i[c] |-> !$isunknown(record_head_i[c]))
    else $error("abj_dma_rd_out: head record of client %0d unknown while valid", c);
  end

  record_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sel_valid_i && !sel_flush_i |-> !$isunknown(sel_record_i))
  else $error("abj_dma_rd_out: burst beat selected from an unknown record");

  realign_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s1_valid_i && !s1_flush_i |-> !$isunknown({s1_offset_i, s1_killed_i, s1_load_i}))
  else $error("abj_dma_rd_out: realign stage holds an unknown offset");
  // verilator lint_on SYNCASYNCNET

endmodule

// TURBO FETCH PIPELINE
// The fetch registers load the pool read data in every cycle, also while the LDPC engine owns
// the macros. The SISOs take them only with in_valid, and the pass writes them only with its
// column write.
module abj_turbo_xcheck #(
    parameter int unsigned InputBits = 160,
    parameter int unsigned LaneBits  = 48,
    parameter int unsigned RowBits   = 10
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 siso_valid_i,
    input logic [InputBits-1:0] siso_in_i,
    input logic                 pass_we_i,
    input logic [RowBits-1:0]   pass_row_i,
    input logic [LaneBits-1:0]  pass_data_i,
    input logic [5:0]              read_en_i,  // four channel columns, two extrinsic
    input logic [5:0][RowBits-1:0] read_row_i
);

  always @(posedge clk_i) begin
    if (rst_ni) begin
      abj_xcheck_pkg::note(abj_xcheck_pkg::TurboSiso, siso_valid_i, $isunknown(siso_in_i));
      abj_xcheck_pkg::note(abj_xcheck_pkg::TurboPass, pass_we_i, $isunknown(pass_data_i));
      abj_xcheck_pkg::note(abj_xcheck_pkg::TurboRead, read_en_i != '0, 1'b0);
    end
  end

  // verilator lint_off SYNCASYNCNET
  siso_in_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) siso_valid_i |-> !$isunknown(siso_in_i))
  else $error("abj_turbo_core: SISO input unknown at in_valid");

  pass_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pass_we_i |-> !$isunknown({pass_row_i, pass_data_i}))
  else $error("abj_turbo_core: interleaved Ls written unknown");

  for (genvar c = 0; c < 6; c++) begin : g_read
    read_row_known_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) read_en_i[c] |-> !$isunknown(read_row_i[c]))
    else $error("abj_turbo_core: row of column read %0d unknown", c);
  end
  // verilator lint_on SYNCASYNCNET

endmodule

// CHECK-NODE LANE SIGNS
// Degree-1 edges never write the sign memory, so their sign reads are unknown from the second
// iteration on. The Q stage takes the sign only for a core edge.
module abj_cn_lane_xcheck (
    input logic clk_i,
    input logic rst_ni,
    input logic q_load_i,
    input logic q_deg1_i,
    input logic sign_i
);

  always @(posedge clk_i) begin
    if (rst_ni) abj_xcheck_pkg::note(abj_xcheck_pkg::LaneSign, q_load_i && !q_deg1_i, $isunknown(sign_i));
  end

  // verilator lint_off SYNCASYNCNET
  deg1_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) q_load_i |-> !$isunknown(q_deg1_i))
  else $error("abj_cn_lane: edge kind unknown at the Q stage");

  sign_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    q_load_i && !q_deg1_i |-> !$isunknown(sign_i))
  else $error("abj_cn_lane: sign of a core edge unknown at the Q stage");
  // verilator lint_on SYNCASYNCNET

endmodule

// SIGN MEMORY WRITES
// Only core edges write the sign memory, and their signs must be known there.
module abj_sign_write_xcheck #(
    parameter int unsigned Lanes = 128
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             sign_we_i,
    input logic [Lanes-1:0] sign_wdata_i
);

  always @(posedge clk_i) begin
    if (rst_ni) abj_xcheck_pkg::note(abj_xcheck_pkg::SignWrite, sign_we_i, $isunknown(sign_wdata_i));
  end

  // verilator lint_off SYNCASYNCNET
  sign_write_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sign_we_i |-> !$isunknown(sign_wdata_i))
  else $error("abj_ldpc_sched: sign memory written with an unknown sign");
  // verilator lint_on SYNCASYNCNET

endmodule

// REPORT
module abj_xcheck_report;

  final begin
    if (!abj_xcheck_pkg::reported) begin
      abj_xcheck_pkg::reported = 1'b1;
      for (int check = 0; check < abj_xcheck_pkg::Checks; check++) begin
        $display("xcheck: %0d taken, %0d unknown while held off: %s", abj_xcheck_pkg::fired[check],
                 abj_xcheck_pkg::held_off[check], abj_xcheck_pkg::label(abj_xcheck_pkg::check_e'(check)));
      end
    end
  end

endmodule

// BINDINGS
bind abj_rr_input abj_rr_input_xcheck u_xcheck (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .take_i       (take),
    .drain_i      (drain_i),
    .mode_i       (mode_q),
    .entry_count_i(entry_in.count),
    .entry_last_i (entry_in.last),
    .head_valid_i (head_valid_o),
    .head_i       (head_q)
);

bind abj_rr_pass abj_rr_pass_xcheck u_xcheck (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .pass_fire_i(pass_fire),
    .active_i   (active),
    .need_i     (need_q),
    .used_i     (used_q),
    .head_i     (head_i)
);

bind abj_dma_rd abj_dma_rd_xcheck #(
    .Clients (NumClients),
    .Enabled (Clients),
    .SlotBits(SlotBits)
) u_xcheck (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .pop_valid_i(pop_valid),
    .pop_hit_i  (pop_hit),
    .landed_i   (landed),
    .head_i     (head_q),
    .pop_slot_i (pop_slot)
);

bind abj_dma_rd_out abj_dma_rd_out_xcheck #(
    .Clients   (NumClients),
    .RecordBits($bits(shape_t)),
    .OffsetBits($bits(s1_offset))
) u_xcheck (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .record_empty_i(record_empty),
    .record_head_i (record_head),
    .sel_valid_i   (sel_valid),
    .sel_flush_i   (sel_flush),
    .sel_grant_i   (sel_grant),
    .sel_record_i  (sel_record),
    .pop_hit_i     (pop_hit_o),
    .record_pop_i  (record_pop),
    .sel_emit_i    (sel_emit),
    .sel_bytes_i   (sel_bytes),
    .sel_out_last_i(sel_out_last),
    .s1_valid_i    (s1_valid),
    .s1_flush_i    (s1_flush),
    .s1_offset_i   (s1_offset),
    .s1_killed_i   (s1_killed),
    .s1_load_i     (s1_load)
);

bind abj_turbo_core abj_turbo_xcheck #(
    .InputBits($bits(siso_in)),
    .LaneBits ($bits(f3_ls_q)),
    .RowBits  (RowBits)
) u_xcheck (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .siso_valid_i (siso_in_valid),
    .siso_in_i    (siso_in),
    .pass_we_i    (col_we[3]),
    .pass_row_i   (col_wrow[3]),
    .pass_data_i  (col_wdata[3]),
    .read_en_i    ({ext_re, col_re}),
    .read_row_i   ({ext_rrow, col_rrow})
);

bind abj_cn_lane abj_cn_lane_xcheck u_xcheck (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .q_load_i(q_load_i),
    .q_deg1_i(q_deg1_i),
    .sign_i  (sign_q)
);

bind abj_ldpc_sched abj_sign_write_xcheck #(
    .Lanes(Lanes)
) u_xcheck (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .sign_we_i   (sign_we_o),
    .sign_wdata_i(sign_wdata_o)
);

bind abj_top abj_xcheck_report u_xcheck_report ();
