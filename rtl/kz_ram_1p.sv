// Single-port RAM with a bit write mask, held in an SRAM macro where one fits.
module kz_ram_1p #(
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned WIDTH = 64
) (
    input  logic                     clk_i,
    input  logic                     cs_i,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] addr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    input  logic [        WIDTH-1:0] wmask_i,
    output logic [        WIDTH-1:0] rdata_o
);

`ifdef SYNTHESIS

  // ==========================================================================
  // MACRO SELECTION
  // ==========================================================================
  // The macro reads only when REN is high and writes only when WEN is high,
  // and both are gated by cs_i so that the array is idle between accesses.
  logic macro_read;
  logic macro_write;

  assign macro_read  = cs_i & ~we_i;
  assign macro_write = cs_i & we_i;

  `define KZ_SRAM_1P(NAME) \
    NAME u_sram ( \
      .A_CLK      (clk_i), \
      .A_MEN      (cs_i), \
      .A_WEN      (macro_write), \
      .A_REN      (macro_read), \
      .A_ADDR     (addr_i), \
      .A_DIN      (wdata_i), \
      .A_DLY      (1'b1), \
      .A_DOUT     (rdata_o), \
      .A_BM       (wmask_i), \
      .A_BIST_CLK (1'b0), \
      .A_BIST_EN  (1'b0), \
      .A_BIST_MEN (1'b0), \
      .A_BIST_WEN (1'b0), \
      .A_BIST_REN (1'b0), \
      .A_BIST_ADDR('0), \
      .A_BIST_DIN ('0), \
      .A_BIST_BM  ('0) \
    );

  if (DEPTH == 2048 && WIDTH == 64) begin : g_2048x64
    `KZ_SRAM_1P(RM_IHPSG13_1P_2048x64_c2_bm_bist)
  end else if (DEPTH == 1024 && WIDTH == 64) begin : g_1024x64
    `KZ_SRAM_1P(RM_IHPSG13_1P_1024x64_c2_bm_bist)
  end else if (DEPTH == 1024 && WIDTH == 32) begin : g_1024x32
    `KZ_SRAM_1P(RM_IHPSG13_1P_1024x32_c2_bm_bist)
  end else if (DEPTH == 1024 && WIDTH == 16) begin : g_1024x16
    `KZ_SRAM_1P(RM_IHPSG13_1P_1024x16_c2_bm_bist)
  end else if (DEPTH == 1024 && WIDTH == 8) begin : g_1024x8
    `KZ_SRAM_1P(RM_IHPSG13_1P_1024x8_c2_bm_bist)
  end else if (DEPTH == 4096 && WIDTH == 16) begin : g_4096x16
    `KZ_SRAM_1P(RM_IHPSG13_1P_4096x16_c3_bm_bist)
  end else if (DEPTH == 4096 && WIDTH == 8) begin : g_4096x8
    `KZ_SRAM_1P(RM_IHPSG13_1P_4096x8_c3_bm_bist)
  end else if (DEPTH == 512 && WIDTH == 64) begin : g_512x64
    `KZ_SRAM_1P(RM_IHPSG13_1P_512x64_c2_bm_bist)
  end else if (DEPTH == 512 && WIDTH == 32) begin : g_512x32
    `KZ_SRAM_1P(RM_IHPSG13_1P_512x32_c2_bm_bist)
  end else if (DEPTH == 512 && WIDTH == 16) begin : g_512x16
    `KZ_SRAM_1P(RM_IHPSG13_1P_512x16_c2_bm_bist)
  end else if (DEPTH == 512 && WIDTH == 8) begin : g_512x8
    `KZ_SRAM_1P(RM_IHPSG13_1P_512x8_c3_bm_bist)
  end else if (DEPTH == 256 && WIDTH == 64) begin : g_256x64
    `KZ_SRAM_1P(RM_IHPSG13_1P_256x64_c2_bm_bist)
  end else if (DEPTH == 256 && WIDTH == 48) begin : g_256x48
    `KZ_SRAM_1P(RM_IHPSG13_1P_256x48_c2_bm_bist)
  end else if (DEPTH == 256 && WIDTH == 32) begin : g_256x32
    `KZ_SRAM_1P(RM_IHPSG13_1P_256x32_c2_bm_bist)
  end else if (DEPTH == 256 && WIDTH == 16) begin : g_256x16
    `KZ_SRAM_1P(RM_IHPSG13_1P_256x16_c2_bm_bist)
  end else if (DEPTH == 256 && WIDTH == 8) begin : g_256x8
    `KZ_SRAM_1P(RM_IHPSG13_1P_256x8_c3_bm_bist)
  end else if (DEPTH == 64 && WIDTH == 64) begin : g_64x64
    `KZ_SRAM_1P(RM_IHPSG13_1P_64x64_c2_bm_bist)
  end else begin : g_flops

    // ========================================================================
    // FLOP ARRAY
    // ========================================================================
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (macro_write) begin
        mem_q[addr_i] <= (mem_q[addr_i] & ~wmask_i) | (wdata_i & wmask_i);
      end
    end

    always_ff @(posedge clk_i) begin
      if (macro_read) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  `undef KZ_SRAM_1P

`else

  // ==========================================================================
  // SIMULATION MODEL
  // ==========================================================================
  // Unknown controls spoil the read data and every word that may have been
  // written. The read data is also unknown after a write, so that no client
  // relies on it.
  logic [WIDTH-1:0] mem_q          [DEPTH];
  logic [WIDTH-1:0] rdata_q;
  logic             access_unknown;
  logic             write_possible;

  assign access_unknown = $isunknown(cs_i) || (cs_i && $isunknown({we_i, addr_i}));
  assign write_possible = (cs_i !== 1'b0) && (we_i !== 1'b0);

  always_ff @(posedge clk_i) begin
    if (access_unknown) begin
      rdata_q <= 'x;
      if (write_possible && !$isunknown(addr_i)) begin
        mem_q[addr_i] <= 'x;
      end else if (write_possible) begin
        for (int unsigned i = 0; i < DEPTH; i++) begin
          mem_q[i] <= 'x;
        end
      end
    end else if (cs_i && we_i) begin
      mem_q[addr_i] <= (mem_q[addr_i] & ~wmask_i) | (wdata_i & wmask_i);
      rdata_q       <= 'x;
    end else if (cs_i) begin
      rdata_q <= mem_q[addr_i];
    end
  end

  assign rdata_o = rdata_q;

`endif

endmodule
