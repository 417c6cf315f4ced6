module abj_axil_bfm
  import abj_dpi_pkg::*;
#(
  parameter int Inst = 0,
  parameter type axil_req_t = abj_pkg::axil_req_t,
  parameter type axil_rsp_t = abj_pkg::axil_rsp_t
) (
  input  logic      clk_i,
  input  logic      rst_ni,
  output axil_req_t req_o,
  input  axil_rsp_t rsp_i
);

  // Outputs change at the falling edge and are sampled just before the rising edge,
  // so a handshake seen at a sample point completes at the next rising edge.
  localparam realtime SampleOffset = 4ns;

  int     gap_pct = 0;      // chance of an idle cycle before a channel is driven
  int     split_pct = 30;   // chance that W trails AW by a cycle
  longint cycle;
  int     protocol_errors;

  initial begin
    req_o = '0;
    cycle = 0;
    protocol_errors = 0;
  end

  always @(posedge clk_i) cycle++;

  task automatic sample_point();
    @(negedge clk_i);
    #(SampleOffset);
  endtask

  task automatic random_gap(int stream);
    while (int'(abj_rand(stream) % 100) < gap_pct) @(negedge clk_i);
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       output logic [1:0] resp, output int expect_resp);
    bit aw_done = 0;
    bit w_done = 0;
    bit w_late;
    @(negedge clk_i);
    random_gap(40 + Inst);
    w_late = int'(abj_rand(42 + Inst) % 100) < split_pct;
    req_o.aw.addr = addr;
    req_o.aw.prot = 3'b000;
    req_o.aw_valid = 1'b1;
    req_o.w.data = data;
    req_o.w.strb = strb;
    req_o.w_valid = !w_late;
    forever begin
      #(SampleOffset);
      if (req_o.aw_valid && req_o.w_valid && rsp_i.aw_ready && rsp_i.w_ready) break;
      if (rsp_i.aw_ready != rsp_i.w_ready && req_o.aw_valid && req_o.w_valid) begin
        protocol_errors++;
        $error("abj_axil_bfm %0d: AWREADY and WREADY differ", Inst);
      end
      if (rsp_i.aw_ready && !req_o.w_valid) begin
        protocol_errors++;
        $error("abj_axil_bfm %0d: AWREADY without W valid", Inst);
      end
      @(negedge clk_i);
      req_o.w_valid = 1'b1;
    end
    @(posedge clk_i);
    expect_resp = abj_model_reg_write(Inst, int'(addr), int'(data), int'(strb));
    @(negedge clk_i);
    req_o.aw_valid = 1'b0;
    req_o.w_valid = 1'b0;
    req_o.b_ready = 1'b1;
    forever begin
      #(SampleOffset);
      if (rsp_i.b_valid) break;
      @(negedge clk_i);
    end
    resp = rsp_i.b_resp;
    @(negedge clk_i);
    req_o.b_ready = 1'b0;
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output logic [1:0] resp,
                      output int expect_resp, output int expect_value, output int expect_mask);
    @(negedge clk_i);
    random_gap(44 + Inst);
    req_o.ar.addr = addr;
    req_o.ar.prot = 3'b000;
    req_o.ar_valid = 1'b1;
    forever begin
      #(SampleOffset);
      if (rsp_i.ar_ready) break;
      @(negedge clk_i);
    end
    expect_resp = abj_model_reg_read(Inst, int'(addr), expect_value, expect_mask);
    @(posedge clk_i);
    @(negedge clk_i);
    req_o.ar_valid = 1'b0;
    req_o.r_ready = 1'b1;
    forever begin
      #(SampleOffset);
      if (rsp_i.r_valid) break;
      @(negedge clk_i);
    end
    data = rsp_i.r.data;
    resp = rsp_i.r.resp;
    @(negedge clk_i);
    req_o.r_ready = 1'b0;
  endtask

  // Holds AR valid across a reset so that the first accepted cycle can be measured.
  task automatic read_across_reset(input logic [11:0] addr, output logic [31:0] data,
                                   output longint accept_cycle);
    logic [1:0] resp;
    req_o.ar.addr = addr;
    req_o.ar.prot = 3'b000;
    req_o.ar_valid = 1'b1;
    forever begin
      #(SampleOffset);
      if (rsp_i.ar_ready) break;
      @(negedge clk_i);
    end
    accept_cycle = cycle + 1;
    @(posedge clk_i);
    @(negedge clk_i);
    req_o.ar_valid = 1'b0;
    req_o.r_ready = 1'b1;
    forever begin
      #(SampleOffset);
      if (rsp_i.r_valid) break;
      @(negedge clk_i);
    end
    data = rsp_i.r.data;
    resp = rsp_i.r.resp;
    @(negedge clk_i);
    req_o.r_ready = 1'b0;
  endtask

  task automatic write_across_reset(input logic [11:0] addr, input logic [31:0] data,
                                    output longint accept_cycle);
    req_o.aw.addr = addr;
    req_o.aw.prot = 3'b000;
    req_o.aw_valid = 1'b1;
    req_o.w.data = data;
    req_o.w.strb = 4'hF;
    req_o.w_valid = 1'b1;
    forever begin
      #(SampleOffset);
      if (rsp_i.aw_ready && rsp_i.w_ready) break;
      @(negedge clk_i);
    end
    accept_cycle = cycle + 1;
    @(posedge clk_i);
    void'(abj_model_reg_write(Inst, int'(addr), int'(data), 15));
    @(negedge clk_i);
    req_o.aw_valid = 1'b0;
    req_o.w_valid = 1'b0;
    req_o.b_ready = 1'b1;
    forever begin
      #(SampleOffset);
      if (rsp_i.b_valid) break;
      @(negedge clk_i);
    end
    @(negedge clk_i);
    req_o.b_ready = 1'b0;
  endtask

  // Responses only follow their own requests
  logic write_open;
  logic read_open;
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      write_open <= 1'b0;
      read_open  <= 1'b0;
    end else begin
      if (req_o.aw_valid && rsp_i.aw_ready && req_o.w_valid && rsp_i.w_ready) write_open <= 1'b1;
      else if (rsp_i.b_valid && req_o.b_ready) write_open <= 1'b0;
      if (req_o.ar_valid && rsp_i.ar_ready) read_open <= 1'b1;
      else if (rsp_i.r_valid && req_o.r_ready) read_open <= 1'b0;
      if (rsp_i.b_valid && !write_open) begin
        protocol_errors++;
        $error("abj_axil_bfm %0d: B valid with no write open", Inst);
      end
      if (rsp_i.r_valid && !read_open) begin
        protocol_errors++;
        $error("abj_axil_bfm %0d: R valid with no read open", Inst);
      end
    end
  end

endmodule
