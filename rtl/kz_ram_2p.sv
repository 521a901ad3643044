// Two-port RAM with one read and one write port, held in an SRAM macro where one fits.
module kz_ram_2p #(
    parameter int unsigned DEPTH = 512,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk_i,
    input  logic                     rd_cs_i,
    input  logic [$clog2(DEPTH)-1:0] rd_addr_i,
    output logic [        WIDTH-1:0] rdata_o,
    input  logic                     wr_cs_i,
    input  logic [$clog2(DEPTH)-1:0] wr_addr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    input  logic [        WIDTH-1:0] wmask_i
);

`ifdef SYNTHESIS

  // ==========================================================================
  // MACRO SELECTION
  // ==========================================================================
  // Port A reads and port B writes. The macro has no collision logic, so a
  // read of the word being written in the same cycle returns undefined data
  // in silicon, whereas the simulation model returns the old word.
  `define KZ_SRAM_2P(NAME) \
    NAME u_sram ( \
      .A_CLK      (clk_i), \
      .A_MEN      (rd_cs_i), \
      .A_WEN      (1'b0), \
      .A_REN      (rd_cs_i), \
      .A_ADDR     (rd_addr_i), \
      .A_DIN      ('0), \
      .A_DLY      (1'b1), \
      .A_DOUT     (rdata_o), \
      .A_BM       ('0), \
      .A_BIST_CLK (1'b0), \
      .A_BIST_EN  (1'b0), \
      .A_BIST_MEN (1'b0), \
      .A_BIST_WEN (1'b0), \
      .A_BIST_REN (1'b0), \
      .A_BIST_ADDR('0), \
      .A_BIST_DIN ('0), \
      .A_BIST_BM  ('0), \
      .B_CLK      (clk_i), \
      .B_MEN      (wr_cs_i), \
      .B_WEN      (wr_cs_i), \
      .B_REN      (1'b0), \
      .B_ADDR     (wr_addr_i), \
      .B_DIN      (wdata_i), \
      .B_DLY      (1'b1), \
      .B_DOUT     (), \
      .B_BM       (wmask_i), \
      .B_BIST_CLK (1'b0), \
      .B_BIST_EN  (1'b0), \
      .B_BIST_MEN (1'b0), \
      .B_BIST_WEN (1'b0), \
      .B_BIST_REN (1'b0), \
      .B_BIST_ADDR('0), \
      .B_BIST_DIN ('0), \
      .B_BIST_BM  ('0) \
    );

  if (DEPTH == 1024 && WIDTH == 32) begin : g_1024x32
    `KZ_SRAM_2P(RM_IHPSG13_2P_1024x32_c2_bm_bist)
  end else if (DEPTH == 1024 && WIDTH == 16) begin : g_1024x16
    `KZ_SRAM_2P(RM_IHPSG13_2P_1024x16_c2_bm_bist)
  end else if (DEPTH == 512 && WIDTH == 32) begin : g_512x32
    `KZ_SRAM_2P(RM_IHPSG13_2P_512x32_c2_bm_bist)
  end else if (DEPTH == 512 && WIDTH == 16) begin : g_512x16
    `KZ_SRAM_2P(RM_IHPSG13_2P_512x16_c2_bm_bist)
  end else if (DEPTH == 512 && WIDTH == 8) begin : g_512x8
    `KZ_SRAM_2P(RM_IHPSG13_2P_512x8_c2_bm_bist)
  end else if (DEPTH == 256 && WIDTH == 32) begin : g_256x32
    `KZ_SRAM_2P(RM_IHPSG13_2P_256x32_c2_bm_bist)
  end else if (DEPTH == 256 && WIDTH == 16) begin : g_256x16
    `KZ_SRAM_2P(RM_IHPSG13_2P_256x16_c2_bm_bist)
  end else if (DEPTH == 256 && WIDTH == 8) begin : g_256x8
    `KZ_SRAM_2P(RM_IHPSG13_2P_256x8_c2_bm_bist)
  end else begin : g_flops

    // ========================================================================
    // FLOP ARRAY
    // ========================================================================
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (wr_cs_i) begin
        mem_q[wr_addr_i] <= (mem_q[wr_addr_i] & ~wmask_i) | (wdata_i & wmask_i);
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_cs_i) begin
        rdata_q <= mem_q[rd_addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  `undef KZ_SRAM_2P

`else

  // ==========================================================================
  // SIMULATION MODEL
  // ==========================================================================
  // Unknown controls spoil the read data and every word that may have been
  // written.
  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if ($isunknown(wr_cs_i) || (wr_cs_i && $isunknown(wr_addr_i))) begin
      if (!$isunknown(wr_addr_i)) begin
        mem_q[wr_addr_i] <= 'x;
      end else begin
        for (int unsigned i = 0; i < DEPTH; i++) begin
          mem_q[i] <= 'x;
        end
      end
    end else if (wr_cs_i) begin
      mem_q[wr_addr_i] <= (mem_q[wr_addr_i] & ~wmask_i) | (wdata_i & wmask_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if ($isunknown(rd_cs_i) || (rd_cs_i && $isunknown(rd_addr_i))) begin
      rdata_q <= 'x;
    end else if (rd_cs_i) begin
      rdata_q <= mem_q[rd_addr_i];
    end
  end

  assign rdata_o = rdata_q;

`endif

endmodule
