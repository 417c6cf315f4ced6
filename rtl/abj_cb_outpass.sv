// Output pass: reads the hard decisions of a code block, checks its CRC and streams its bits.
module abj_cb_outpass #(
    parameter abj_pkg::abj_cfg_t Cfg = abj_pkg::AbjDefaultCfg,
    localparam int unsigned Lanes = Cfg.Lanes
) (
    input logic clk_i,
    // The lint counts the disable iff of the assertions as a synchronous use of the reset.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // PASS
    input  logic        start_i,
    input  logic        write_i,     // also stream the output bits
    input  logic [ 8:0] z_i,
    input  logic [ 2:0] chunks_i,
    input  logic [13:0] kprime_i,    // bits under the CRC
    input  logic [13:0] out_bits_i,  // bits sent to the packer
    input  logic [ 1:0] crc_sel_i,
    output logic        busy_o,
    output logic        done_o,
    output logic        crc_ok_o,

    // DECODER OUTPUT PORT
    input  logic             core_ready_i,
    output logic             core_valid_o,
    output logic [      6:0] core_col_o,
    output logic [      1:0] core_chunk_o,
    input  logic             core_valid_i,
    input  logic [Lanes-1:0] core_hard_i,

    // BIT STREAM, FIRST BIT IN BIT 63
    output logic        word_valid_o,
    input  logic        word_ready_i,
    output logic [63:0] word_o,
    output logic [ 6:0] word_bits_o,
    output logic        word_last_o
);

  localparam int unsigned ColBits = 384;
  localparam int unsigned RingBits = 512;
  localparam int unsigned PtrBits = $clog2(RingBits);
  localparam int unsigned WordBits = 64;

  typedef enum logic [1:0] {
    OpIdle,
    OpRun,
    OpCrc
  } state_e;

  state_e        state_q;
  logic          write_q;
  logic   [ 8:0] z_q;
  logic   [ 2:0] chunks_q;
  logic   [13:0] kprime_q;
  logic   [ 1:0] crc_sel_q;

  assign busy_o = state_q != OpIdle;

  always_ff @(posedge clk_i) begin
    if (start_i && state_q == OpIdle) begin
      write_q   <= write_i;
      z_q       <= z_i;
      chunks_q  <= chunks_i;
      kprime_q  <= kprime_i;
      crc_sel_q <= crc_sel_i;
    end
  end

  // CHUNK READS
  logic [ 6:0] col_q;
  logic [ 2:0] issued_q;
  logic [14:0] col_base_q;  // bits in the columns before col_q
  logic        col_full_q;
  logic [ 1:0] back_chunk_q;
  logic [ 2:0] back_count_q;
  logic        more_cols_q;  // col_q holds bits under the CRC
  logic        issue;
  logic        ring_write;

  // The request leaves almost straight from registers, because the core turns it into the
  // address of every pool macro in the same cycle.
  assign core_valid_o = state_q == OpRun && more_cols_q && !col_full_q && issued_q < chunks_q;
  assign core_col_o = col_q;
  assign core_chunk_o = issued_q[1:0];
  assign issue = core_valid_o && core_ready_i;

  // COLUMN GATHER
  // Lane i of chunk c holds element i * C + c.
  logic [ColBits-1:0] col_bits_q;

  always_ff @(posedge clk_i) begin
    if (core_valid_i) begin
      for (int unsigned x = 0; x < ColBits; x++) begin
        unique case (chunks_q)
          3'd1: if (x < Lanes) col_bits_q[x] <= core_hard_i[x];
          3'd2: if (x < 2 * Lanes && 2'(x % 2) == back_chunk_q) col_bits_q[x] <= core_hard_i[x/2];
          3'd4: if (2'(x % 4) == back_chunk_q) col_bits_q[x] <= core_hard_i[x/4];
          default: if (2'(x % 3) == back_chunk_q) col_bits_q[x] <= core_hard_i[x/3];
        endcase
      end
    end
  end

  // RING OF STREAM BITS
  logic [RingBits-1:0] ring_q;
  logic [ PtrBits-1:0] wr_ptr_q;
  logic [ PtrBits-1:0] rd_ptr_q;
  logic [   PtrBits:0] count_q;
  logic [RingBits-1:0] placed;
  logic [RingBits-1:0] place_mask;
  logic [RingBits-1:0] col_wide;
  logic [   PtrBits:0] space;

  assign col_wide = RingBits'(col_bits_q);
  assign placed = (col_wide << wr_ptr_q) | (col_wide >> (RingBits - 32'(wr_ptr_q)));
  assign space = (PtrBits + 1)'(RingBits) - count_q;
  assign ring_write = col_full_q && space >= (PtrBits + 1)'(z_q);

  always_comb begin
    for (int unsigned j = 0; j < RingBits; j++) begin
      place_mask[j] = (PtrBits'(j) - wr_ptr_q) < PtrBits'(z_q);
    end
  end

  // WORD STREAM
  // The bits left for the CRC and for the packer are counted down, so that the word size
  // leaves a register and not a subtraction.
  logic                       first_q;
  logic        [        14:0] left_crc_q;
  logic signed [        15:0] left_out_q;
  logic                       crc_last;
  logic                       out_active;
  logic                       have_word;
  logic                       emit;
  logic        [WordBits-1:0] ring_word;
  logic        [         6:0] crc_bits;

  assign crc_last = left_crc_q <= 15'(WordBits);
  assign crc_bits = crc_last ? 7'(left_crc_q) : 7'(WordBits);
  assign out_active = write_q && left_out_q > 0;
  assign have_word = state_q == OpRun && left_crc_q != '0 &&
      (32'(count_q) >= WordBits || 32'(count_q) >= 32'(left_crc_q));
  assign emit = have_word && (!out_active || word_ready_i);

  always_comb begin
    for (int unsigned k = 0; k < WordBits; k++) begin
      ring_word[WordBits-1-k] = ring_q[{rd_ptr_q[PtrBits-1:6], 6'(k)}];
    end
  end

  assign word_valid_o = have_word && out_active;
  assign word_o = ring_word;
  assign word_bits_o = (left_out_q <= $signed(16'(WordBits))) ? 7'(left_out_q) : 7'(WordBits);
  assign word_last_o = left_out_q <= $signed(16'(WordBits));

  // CRC
  // The word is registered on its way in, which keeps the ring read and the CRC step apart.
  logic                crc_valid;
  logic [        23:0] unused_crc;
  logic                crc_zero;
  logic                crc_in_valid_q;
  logic                crc_in_first_q;
  logic                crc_in_last_q;
  logic [WordBits-1:0] crc_in_data_q;
  logic [         6:0] crc_in_bits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_in_valid_q <= 1'b0;
    end else begin
      crc_in_valid_q <= emit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      crc_in_first_q <= first_q;
      crc_in_last_q  <= crc_last;
      crc_in_data_q  <= ring_word;
      crc_in_bits_q  <= crc_bits;
    end
  end

  abj_crc u_crc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(crc_in_valid_q),
      .first_i(crc_in_first_q),
      .last_i (crc_in_last_q),
      .sel_i  (crc_sel_q),
      .data_i (crc_in_data_q),
      .bits_i (crc_in_bits_q),
      .valid_o(crc_valid),
      .crc_o  (unused_crc),
      .zero_o (crc_zero)
  );

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= OpIdle;
      col_q        <= '0;
      issued_q     <= '0;
      back_chunk_q <= '0;
      col_base_q   <= '0;
      more_cols_q  <= 1'b0;
      col_full_q   <= 1'b0;
      back_count_q <= '0;
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      count_q      <= '0;
      first_q      <= 1'b0;
      left_crc_q   <= '0;
      left_out_q   <= '0;
      done_o       <= 1'b0;
      crc_ok_o     <= 1'b0;
    end else begin
      done_o <= 1'b0;

      if (issue) begin
        issued_q     <= issued_q + 3'd1;
        back_chunk_q <= issued_q[1:0];
      end
      if (core_valid_i) begin
        back_count_q <= back_count_q + 3'd1;
        if (back_count_q == chunks_q - 3'd1) begin
          back_count_q <= '0;
          col_full_q   <= 1'b1;
        end
      end

      if (ring_write) begin
        col_full_q  <= 1'b0;
        issued_q    <= '0;
        col_q       <= col_q + 7'd1;
        col_base_q  <= col_base_q + 15'(z_q);
        more_cols_q <= col_base_q + 15'(z_q) < 15'(kprime_q);
        wr_ptr_q    <= wr_ptr_q + PtrBits'(z_q);
      end
      if (emit) begin
        rd_ptr_q   <= rd_ptr_q + PtrBits'(WordBits);
        first_q    <= 1'b0;
        left_crc_q <= left_crc_q - 15'(crc_bits);
        left_out_q <= left_out_q - 16'(crc_bits);
      end
      // The last word can hold fewer bits than a full word, so the count ends at zero.
      if (emit && crc_last) begin
        count_q <= '0;
      end else begin
        count_q <= count_q + (ring_write ? (PtrBits + 1)'(z_q) : '0) -
            (emit ? (PtrBits + 1)'(WordBits) : '0);
      end

      unique case (state_q)
        OpIdle: begin
          if (start_i) begin
            state_q      <= OpRun;
            col_q        <= '0;
            issued_q     <= '0;
            col_base_q   <= '0;
            more_cols_q  <= 1'b1;
            col_full_q   <= 1'b0;
            back_count_q <= '0;
            wr_ptr_q     <= '0;
            rd_ptr_q     <= '0;
            count_q      <= '0;
            first_q      <= 1'b1;
            left_crc_q   <= 15'(kprime_i);
            left_out_q   <= 16'(out_bits_i);
          end
        end
        OpRun: begin
          if (emit && crc_last) state_q <= OpCrc;
        end
        default: begin
          if (crc_valid) begin
            state_q  <= OpIdle;
            done_o   <= 1'b1;
            crc_ok_o <= crc_zero;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (ring_write) begin
      ring_q <= (ring_q & ~place_mask) | (placed & place_mask);
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  no_stray_data_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_valid_i |-> state_q == OpRun)
  else $error("abj_cb_outpass: hard decisions outside a pass");

  no_write_after_last_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) emit && crc_last |-> !ring_write)
  else $error("abj_cb_outpass: column written with the last word");

  ring_no_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= RingBits)
  else $error("abj_cb_outpass: ring overflow");

  supported_chunks_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start_i |-> chunks_i inside {3'd1, 3'd2, 3'd3, 3'd4})
  else $error("abj_cb_outpass: %0d chunks per circulant", chunks_i);
`endif

endmodule
