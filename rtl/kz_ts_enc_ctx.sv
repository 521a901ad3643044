// Context store of the time-series encoder: context RAMs, prefetch register and write-back.
module kz_ts_enc_ctx
  import kz_pkg::*;
  import kz_ts_enc_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  kz_announce_t                announce_i,
    input  logic                        work_valid_i,
    input  logic         [STREAM_W-1:0] work_stream_i,
    input  kz_ts_ctx_t                  work_ctx_i,
    input  logic                        demand_valid_i,
    input  logic         [STREAM_W-1:0] demand_stream_i,
    input  logic                        swap_i,
    output logic                        pf_full_o,
    output logic         [STREAM_W-1:0] pf_stream_o,
    output kz_ts_ctx_t                  pf_ctx_o,
    output logic                        busy_o
);

  localparam int unsigned RAM_W = CTX_WORDS * WORD_W;

  // ==========================================================================
  // PORT CHOICE
  // ==========================================================================
  // A swap writes the working context back and takes the prefetch register in
  // the same cycle. Reads wait for it. A demand may replace a prefetched
  // context, which is always a clean copy. A prefetch never reads the working
  // stream, whose RAM copy is stale.
  logic                      pf_full_q;
  logic                      pf_read_q;
  logic                      pf_fresh_q;
  logic       [STREAM_W-1:0] pf_stream_q;
  kz_ts_ctx_t                pf_ctx_q;
  logic       [ STREAMS-1:0] written_q;  // context stored since reset

  logic                      write_back;
  logic                      want_demand;
  logic                      want_prefetch;
  logic                      read;
  logic       [STREAM_W-1:0] read_stream;

  assign write_back = swap_i && work_valid_i;
  assign want_demand = demand_valid_i && !pf_read_q;
  assign want_prefetch = announce_i.valid && !pf_full_q && !pf_read_q
                      && !(work_valid_i && work_stream_i == announce_i.stream);
  assign read = !swap_i && (want_demand || want_prefetch);
  assign read_stream = want_demand ? demand_stream_i : announce_i.stream;

  // ==========================================================================
  // CONTEXT RAMS
  // ==========================================================================
  logic                             ram_cs;
  logic [ STREAM_W-1:0]             ram_addr;
  logic [    RAM_W-1:0]             ram_wdata;
  logic [CTX_WORDS-1:0][WORD_W-1:0] ram_rdata;
  logic [    RAM_W-1:0]             ram_rdata_all;

  assign ram_cs    = write_back || read;
  assign ram_addr  = write_back ? work_stream_i : read_stream;
  assign ram_wdata = RAM_W'(work_ctx_i);
  assign ram_rdata_all = ram_rdata;

  for (genvar word = 0; word < CTX_WORDS; word++) begin : g_ram
    kz_ram_1p #(
        .DEPTH(STREAMS),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk_i  (clk_i),
        .cs_i   (ram_cs),
        .we_i   (write_back),
        .addr_i (ram_addr),
        .wdata_i(ram_wdata[word*WORD_W+:WORD_W]),
        .wmask_i('1),
        .rdata_o(ram_rdata[word])
    );
  end

  // ==========================================================================
  // WRITTEN STREAMS
  // ==========================================================================
  // A stream not written since reset reads as zero, so the RAMs need no sweep.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else if (write_back) begin
      written_q[work_stream_i] <= 1'b1;
    end
  end

  // ==========================================================================
  // PREFETCH REGISTER
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_read_q <= 1'b0;
    end else if (read || pf_read_q) begin
      pf_read_q <= read;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_full_q <= 1'b0;
    end else if (pf_read_q || read || swap_i) begin
      pf_full_q <= pf_read_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_stream_q <= '0;
      pf_fresh_q  <= 1'b0;
    end else if (read) begin
      pf_stream_q <= read_stream;
      pf_fresh_q  <= !written_q[read_stream];
    end
  end

  // The RAM data is registered with nothing in front.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_ctx_q <= '0;
    end else if (pf_read_q) begin
      pf_ctx_q <= ram_rdata_all[CTX_W-1:0];
    end
  end

  assign pf_full_o   = pf_full_q;
  assign pf_stream_o = pf_stream_q;
  assign pf_ctx_o    = pf_fresh_q ? '0 : pf_ctx_q;
  assign busy_o      = pf_read_q;

  logic unused_rdata;
  assign unused_rdata = ^ram_rdata_all[RAM_W-1:CTX_W];

endmodule
