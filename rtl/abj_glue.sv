// Table read share and completion-B decode of the top.
module abj_glue (
    input  logic clk_i,
    input  logic rst_ni,

    // TABLE REQUESTERS
    input  logic              [1:0] table_req_valid_i,
    output logic              [1:0] table_req_ready_o,
    input  abj_pkg::dma_req_t [1:0] table_req_i,
    output logic              [1:0] table_valid_o,
    input  logic              [1:0] table_ready_i,
    output abj_pkg::dma_rd_t  [1:0] table_o,

    // TABLE CLIENT
    output logic              client_req_valid_o,
    input  logic              client_req_ready_i,
    output abj_pkg::dma_req_t client_req_o,
    input  logic              client_valid_i,
    output logic              client_ready_o,
    input  abj_pkg::dma_rd_t  client_i,

    // WRITE RESPONSES
    input  logic              b_valid_i,
    input  logic              b_ready_i,  // as driven by the DMA
    input  abj_pkg::axi_id_t  b_id_i,
    input  logic              b_error_i,  // resp[1], SLVERR or DECERR
    output logic              cpl_b_valid_o,
    output logic              cpl_b_error_o
);

  import abj_pkg::*;

  // TABLE CLIENT SHARING
  abj_dma_rd_share #(
      .Depth(4)
  ) u_table_share (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .req_valid_i       (table_req_valid_i),
      .req_ready_o       (table_req_ready_o),
      .req_i             (table_req_i),
      .rd_valid_o        (table_valid_o),
      .rd_ready_i        (table_ready_i),
      .rd_o              (table_o),
      .client_req_valid_o(client_req_valid_o),
      .client_req_ready_i(client_req_ready_i),
      .client_req_o      (client_req_o),
      .client_valid_i    (client_valid_i),
      .client_ready_o    (client_ready_o),
      .client_i          (client_i)
  );

  // COMPLETION RESPONSES
  // The interrupt count takes each completion entry at the B handshake of its write.
  assign cpl_b_valid_o = b_valid_i && b_ready_i && b_id_i == AxiIdBits'(DmaCpl);
  assign cpl_b_error_o = b_error_i;

endmodule
