// Code table header read and check for CODE_LOAD jobs.
module abj_code_load
  import abj_pkg::*;
(
    input logic clk_i,
    // Assertions are disabled on the reset, which lint counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // JOB
    input  logic      start_valid_i,
    output logic      start_ready_o,
    input  job_id_t   start_job_i,
    input  axi_addr_t start_addr_i,
    input  logic      start_bg2_i,
    output logic      done_valid_o,
    output job_id_t   done_job_o,
    output status_e   done_status_o,

    // TABLE DMA CLIENT
    output logic     rd_req_valid_o,
    input  logic     rd_req_ready_i,
    output dma_req_t rd_req_o,
    input  logic     rd_valid_i,
    output logic     rd_ready_o,
    // The header is one full beat, so the byte count is not needed.
    /* verilator lint_off UNUSEDSIGNAL */
    input  dma_rd_t  rd_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned HeaderBytes = 32;
  localparam int unsigned Words = HeaderBytes / 4;

  typedef enum logic [1:0] {
    LoadIdle,
    LoadRequest,
    LoadData,
    LoadCheck
  } load_state_e;

  load_state_e                   state_q;
  job_id_t                       job_q;
  logic                          bg2_q;
  logic        [      1:0]       resp_q;
  logic                          killed_q;
  logic        [Words-1:0][31:0] header_q;
  dma_req_t                      req_q;

  // HEADER CHECK
  logic                          header_ok;

  assign header_ok = header_q[0] == CodeTableMagic
                     && header_q[1][7:0] == (bg2_q ? 8'd2 : 8'd1)
                     && header_q[2][15:0] == (bg2_q ? 16'(Bg2Edges) : 16'(Bg1Edges))
                     && header_q[3][7:0] == (bg2_q ? 8'(Bg2Rows) : 8'(Bg1Rows))
                     && header_q[3][23:16] == (bg2_q ? 8'(Bg2Cols) : 8'(Bg1Cols))
                     && header_q[4] == '0 && header_q[5] == '0
                     && header_q[6] == '0 && header_q[7] == '0;

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= LoadIdle;
      job_q        <= '0;
      bg2_q        <= 1'b0;
      resp_q       <= AxiRespOkay;
      killed_q     <= 1'b0;
      done_valid_o <= 1'b0;
    end else begin
      done_valid_o <= 1'b0;
      unique case (state_q)
        LoadIdle: begin
          if (start_valid_i) begin
            state_q  <= LoadRequest;
            job_q    <= start_job_i;
            bg2_q    <= start_bg2_i;
            resp_q   <= AxiRespOkay;
            killed_q <= 1'b0;
          end
        end
        LoadRequest: begin
          if (rd_req_ready_i) begin
            state_q <= LoadData;
          end
        end
        LoadData: begin
          if (rd_valid_i) begin
            killed_q <= killed_q || rd_i.killed;
            if (rd_i.resp[1] && !resp_q[1]) begin
              resp_q <= rd_i.resp;
            end
            if (rd_i.last) begin
              state_q <= LoadCheck;
            end
          end
        end
        LoadCheck: begin
          state_q      <= LoadIdle;
          done_valid_o <= 1'b1;
        end
        default: state_q <= LoadIdle;
      endcase
    end
  end

  // DATAPATH
  always_ff @(posedge clk_i) begin
    if (state_q == LoadIdle && start_valid_i) begin
      req_q.addr <= start_addr_i;
      req_q.len  <= DmaLenWidth'(HeaderBytes);
      req_q.job  <= start_job_i;
    end
    if (state_q == LoadData && rd_valid_i) begin
      header_q <= rd_i.data[8*HeaderBytes-1:0];
    end
    if (state_q == LoadCheck) begin
      done_job_o <= job_q;
      if (killed_q) begin
        done_status_o <= StAborted;
      end else if (resp_q == 2'(AxiRespDecErr)) begin
        done_status_o <= StDecErr;
      end else if (resp_q == 2'(AxiRespSlvErr)) begin
        done_status_o <= StSlvErr;
      end else begin
        done_status_o <= header_ok ? StOk : StTableError;
      end
    end
  end

  assign start_ready_o  = state_q == LoadIdle;
  assign rd_req_valid_o = state_q == LoadRequest;
  assign rd_req_o       = req_q;
  assign rd_ready_o     = 1'b1;

`ifndef SYNTHESIS
  // ASSERTIONS
  req_stable_a :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
      rd_req_o
  ))
  else $error("abj_code_load: table request changed before it was taken");

  data_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |-> state_q == LoadData)
  else $error("abj_code_load: table data with no read outstanding");

  one_beat_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |-> rd_i.last)
  else $error("abj_code_load: header read longer than one beat");
`endif

endmodule
