// Load stage of the classifier: a record's sums and checks against its frame context.
module kz_ingest_eval
  import kz_pkg::*;
  import kz_ingest_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [RAW_LEN_W-1:0] cfg_frame_limit_i,

    input logic                              class_eval_load_i,
    input kz_ingest_ctx_t                    class_eval_ctx_i,
    input kz_ingest_ctx_t                    class_eval_wb_ctx_i,
    input logic                              class_eval_forward_i,
    input logic           [RECORD_LEN_W-1:0] class_eval_len_i,
    input kz_mode_e                          class_eval_mode_i,
    input logic                              class_eval_open_i,
    input kz_stream_cfg_t                    class_eval_cfg_i,
    input logic           [PAGE_COUNT_W-1:0] class_eval_avail_pages_i,

    output kz_ingest_eval_t eval_class_o
);

  // ==========================================================================
  // HELPERS
  // ==========================================================================
  function automatic logic length_ok(input kz_mode_e mode, input logic [RECORD_LEN_W-1:0] len);
    if (mode == MODE_TS || mode == MODE_TS_LZSS) begin
      return len == RECORD_LEN_W'(RECORD_TS);
    end
    return (len >= RECORD_LEN_W'(RECORD_MIN)) && (len <= RECORD_LEN_W'(RECORD_MAX));
  endfunction

  function automatic logic [FRAME_PAGES_W-1:0] pages_of(input logic [WC_W-1:0] wc);
    logic [WC_W:0] rounded;
    rounded = {1'b0, wc} + (WC_W + 1)'(PAGE_BYTES - 1);
    return FRAME_PAGES_W'(rounded >> $clog2(PAGE_BYTES));
  endfunction

  // ==========================================================================
  // RECORD SIDE
  // ==========================================================================
  // The limit less the record, the record's worst case rounded up to pages
  // and the available pages less the record's page bits are formed beside
  // the context read, whose data come late from the macro.
  logic [      WC_W-1:0] worst;
  logic [   RAW_LEN_W:0] limit_left;
  logic [        WC_W:0] round_add;
  logic [PAGE_COUNT_W:0] avail_left;  // signed
  logic [      WC_W-1:0] open_wc;

  assign worst = WC_W'(record_worst_bytes(class_eval_mode_i, class_eval_len_i));
  assign limit_left = {1'b0, cfg_frame_limit_i} - (RAW_LEN_W + 1)'(class_eval_len_i);
  assign round_add = (WC_W + 1)'(worst) + (WC_W + 1)'(PAGE_BYTES - 1);
  assign avail_left = {1'b0, class_eval_avail_pages_i} - (PAGE_COUNT_W + 1)'(round_add[WC_W:8]);
  assign open_wc = WC_W'(WC_OPEN) + WC_W'(record_worst_bytes(
      class_eval_cfg_i.mode, class_eval_len_i
  ));

  // ==========================================================================
  // CONTEXT SIDE
  // ==========================================================================
  // The sums that take the context are formed twice, from the read data and
  // from the write register of the dispatch before, and the forward select
  // picks a result. This keeps the multiplexer off the read data's way into
  // the adders.
  localparam int unsigned CTX_SOURCES = 2;  // read data, write register

  kz_ingest_ctx_t                     source_ctx     [CTX_SOURCES];
  logic           [    RAW_LEN_W-1:0] source_raw     [CTX_SOURCES];
  logic           [         WC_W-1:0] source_wc      [CTX_SOURCES];
  logic                               source_limit_ok[CTX_SOURCES];
  logic           [FRAME_PAGES_W-1:0] source_resv    [CTX_SOURCES];
  logic           [FRAME_PAGES_W-1:0] source_need    [CTX_SOURCES];
  logic                               source_space_ok[CTX_SOURCES];

  assign source_ctx[0] = class_eval_ctx_i;
  assign source_ctx[1] = class_eval_wb_ctx_i;

  for (genvar source = 0; source < CTX_SOURCES; source++) begin : g_source
    logic                     round_carry;
    logic [FRAME_PAGES_W-1:0] resv_low;
    logic [FRAME_PAGES_W-1:0] resv_high;
    logic                     partial_page;

    assign source_raw[source] = source_ctx[source].raw_len + RAW_LEN_W'(class_eval_len_i);
    assign source_wc[source] = source_ctx[source].wc + worst;
    assign source_limit_ok[source] = !limit_left[RAW_LEN_W]
                                   && ({1'b0, source_ctx[source].raw_len} <= limit_left);

    // pages_of(wc) with the rounding moved to the record's side. The
    // context's page bits are added to the record's, once with and once
    // without the carry of the byte bits, which only picks.
    assign round_carry = 1'(({1'b0, source_ctx[source].wc[7:0]} + {1'b0, round_add[7:0]}) >> 8);
    assign resv_low = FRAME_PAGES_W'(source_ctx[source].wc[WC_W-1:8])
                    + FRAME_PAGES_W'(round_add[WC_W:8]);
    assign resv_high = resv_low + 1'b1;
    assign source_resv[source] = round_carry ? resv_high : resv_low;
    assign source_need[source] = source_resv[source] - source_ctx[source].resv;

    // Room for the new reservation. An open frame always holds the whole
    // pages of its worst-case count, so the new pages come to the record's
    // page bits plus the carry less one if the count has a partial page. The
    // context only picks one of three tests.
    assign partial_page = source_ctx[source].wc[7:0] != '0;
    assign source_space_ok[source] = (round_carry == partial_page) ? !avail_left[PAGE_COUNT_W]
                                   : round_carry ? (!avail_left[PAGE_COUNT_W] && avail_left != '0)
                                                 : (!avail_left[PAGE_COUNT_W] || avail_left == '1);
  end

  // ==========================================================================
  // RESULT
  // ==========================================================================
  kz_ingest_eval_t eval_d;

  always_comb begin
    eval_d              = '0;
    eval_d.open         = class_eval_open_i;
    eval_d.limit_ok     = source_limit_ok[class_eval_forward_i];
    eval_d.raw          = source_raw[class_eval_forward_i];
    eval_d.wc           = source_wc[class_eval_forward_i];
    eval_d.resv         = source_resv[class_eval_forward_i];
    eval_d.need         = source_need[class_eval_forward_i];
    eval_d.mode_bad     = !length_ok(class_eval_mode_i, class_eval_len_i);
    eval_d.space_ok     = source_space_ok[class_eval_forward_i];
    eval_d.new_enable   = class_eval_cfg_i.enable;
    eval_d.new_mode     = class_eval_cfg_i.mode;
    eval_d.new_window   = class_eval_cfg_i.window;
    eval_d.new_wc       = open_wc;
    eval_d.new_resv     = pages_of(open_wc);
    eval_d.new_mode_bad = !length_ok(class_eval_cfg_i.mode, class_eval_len_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eval_class_o <= '0;
    end else if (class_eval_load_i) begin
      eval_class_o <= eval_d;
    end
  end

endmodule
