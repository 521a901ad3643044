module tb;
  import kz_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int OFFSET_MIN = -3;
  localparam int OFFSET_MAX = 3;
  localparam int RACE_LEAD = 4;  // cycles from the start of a race to its AR
  localparam int unsigned RESV_CHUNK = 31;  // widest reservation request
  localparam int unsigned COLD_BLOCKS_USED = 20;

  // ==========================================================================
  // CLOCK AND RESET
  // ==========================================================================
  logic            clk;
  logic            rst_n;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // DEVICES UNDER TEST
  // ==========================================================================
  logic                               tier_init_done;

  logic           [       S_ID_W-1:0] arid;
  logic           [     S_ADDR_W-1:0] araddr;
  logic           [              7:0] arlen;
  logic           [              2:0] arsize;
  logic           [              1:0] arburst;
  logic                               arvalid;
  logic                               arready;
  logic           [       S_ID_W-1:0] rid;
  logic           [     S_DATA_W-1:0] rdata;
  logic           [              1:0] rresp;
  logic                               rlast;
  logic                               rvalid;
  logic                               rready;
  logic                               awready;
  logic                               wready;
  logic           [       S_ID_W-1:0] bid;
  logic           [              1:0] bresp;
  logic                               bvalid;

  logic                               commit_valid;
  kz_commit_t                         commit;
  logic                               commit_ready;
  logic                               check_ready;
  logic                               check_rsp_valid;
  kz_tier_entry_t                     check_rsp;
  logic                               hotq_nonempty;
  logic                               lookup_valid;
  kz_lookup_t                         lookup;
  logic                               lookup_ready;
  logic                               lookup_rsp_valid;
  kz_tier_entry_t                     lookup_rsp;
  kz_pin_t        [              1:0] pins;
  logic                               dir_valid;
  kz_frame_idx_t                      dir_idx;
  logic                               dir_rsp_valid;
  kz_tier_entry_t                     dir_rsp;
  logic                               head_valid;
  kz_frame_idx_t                      head_idx;
  logic                               upd_valid;
  kz_frame_idx_t                      upd_idx;
  kz_tier_entry_t                     upd_entry;
  logic                               upd_ready;
  kz_tier_evt_t                       tier_evt;

  logic                               dec_req_valid;
  kz_dec_req_t                        dec_req;
  logic                               dec_req_ready;
  logic                               dec_valid;
  logic           [              7:0] dec_data;
  logic                               dec_error;
  logic                               dec_ready;
  logic                               read_idle;
  kz_count_t                          read_count;
  kz_irq_t                            read_irq;

  logic                               hot_rd_valid;
  kz_hot_rd_t                         hot_rd;
  logic                               hot_rd_ready;
  logic                               hot_rdata_valid;
  logic           [       WORD_W-1:0] hot_rdata;
  logic           [       PAGE_W-1:0] hot_link_page;
  logic           [       PAGE_W-1:0] hot_link_next;

  logic                               resv_valid;
  logic           [FRAME_PAGES_W-1:0] resv_pages;
  logic           [ PAGE_COUNT_W-1:0] avail_pages;
  logic           [ PAGE_COUNT_W-1:0] used_pages;
  logic           [ PAGE_COUNT_W-1:0] reserved_pages;
  logic                               alloc_valid;
  logic                               alloc_has_prev;
  logic           [       PAGE_W-1:0] alloc_prev;
  logic                               alloc_ready;
  logic           [       PAGE_W-1:0] alloc_page;
  logic                               wr_valid;
  kz_hot_wr_t                         wr;
  logic                               free_valid;
  kz_hot_free_t                       free_request;
  logic                               free_ready;

  kz_hot u_hot (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .resv_valid_i         (resv_valid),
      .resv_pages_i         (resv_pages),
      .avail_pages_o        (avail_pages),
      .release_valid_i      (1'b0),
      .release_pages_i      ('0),
      .used_pages_o         (used_pages),
      .resv_pages_o         (reserved_pages),
      .alloc_valid_i        (alloc_valid),
      .alloc_has_prev_i     (alloc_has_prev),
      .alloc_prev_i         (alloc_prev),
      .alloc_ready_o        (alloc_ready),
      .alloc_page_o         (alloc_page),
      .wr_valid_i           (wr_valid),
      .wr_i                 (wr),
      .decomp_rd_valid_i    (hot_rd_valid),
      .decomp_rd_i          (hot_rd),
      .decomp_rd_ready_o    (hot_rd_ready),
      .decomp_rdata_valid_o (hot_rdata_valid),
      .decomp_rdata_o       (hot_rdata),
      .decomp_link_page_i   (hot_link_page),
      .decomp_link_next_o   (hot_link_next),
      .migrate_rd_valid_i   (1'b0),
      .migrate_rd_i         ('0),
      .migrate_rd_ready_o   (),
      .migrate_rdata_valid_o(),
      .migrate_rdata_o      (),
      .migrate_link_page_i  ('0),
      .migrate_link_next_o  (),
      .free_valid_i         (free_valid),
      .free_i               (free_request),
      .free_ready_o         (free_ready)
  );

  kz_tier u_tier (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .init_done_o         (tier_init_done),
      .commit_valid_i      (commit_valid),
      .commit_i            (commit),
      .commit_ready_o      (commit_ready),
      .check_valid_i       (1'b0),
      .check_idx_i         ('0),
      .check_ready_o       (check_ready),
      .check_rsp_valid_o   (check_rsp_valid),
      .check_rsp_o         (check_rsp),
      .hotq_nonempty_o     (hotq_nonempty),
      .lookup_valid_i      (lookup_valid),
      .lookup_i            (lookup),
      .lookup_ready_o      (lookup_ready),
      .lookup_rsp_valid_o  (lookup_rsp_valid),
      .lookup_rsp_o        (lookup_rsp),
      .pins_i              (pins),
      .dir_valid_i         (dir_valid),
      .dir_idx_i           (dir_idx),
      .dir_rsp_valid_o     (dir_rsp_valid),
      .dir_rsp_o           (dir_rsp),
      .migrate_head_valid_o(head_valid),
      .migrate_head_o      (head_idx),
      .migrate_pop_i       (head_valid),
      .migrate_upd_valid_i (upd_valid),
      .migrate_upd_idx_i   (upd_idx),
      .migrate_upd_entry_i (upd_entry),
      .migrate_upd_ready_o (upd_ready),
      .evt_o               (tier_evt)
  );

  kz_read_port u_read_port (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .init_done_i       (tier_init_done),
      .port_block_i      (1'b0),
      .s_axi_awid_i      ('0),
      .s_axi_awaddr_i    ('0),
      .s_axi_awlen_i     ('0),
      .s_axi_awsize_i    ('0),
      .s_axi_awburst_i   ('0),
      .s_axi_awvalid_i   (1'b0),
      .s_axi_awready_o   (awready),
      .s_axi_wdata_i     ('0),
      .s_axi_wstrb_i     ('0),
      .s_axi_wlast_i     (1'b0),
      .s_axi_wvalid_i    (1'b0),
      .s_axi_wready_o    (wready),
      .s_axi_bid_o       (bid),
      .s_axi_bresp_o     (bresp),
      .s_axi_bvalid_o    (bvalid),
      .s_axi_bready_i    (1'b1),
      .s_axi_arid_i      (arid),
      .s_axi_araddr_i    (araddr),
      .s_axi_arlen_i     (arlen),
      .s_axi_arsize_i    (arsize),
      .s_axi_arburst_i   (arburst),
      .s_axi_arvalid_i   (arvalid),
      .s_axi_arready_o   (arready),
      .s_axi_rid_o       (rid),
      .s_axi_rdata_o     (rdata),
      .s_axi_rresp_o     (rresp),
      .s_axi_rlast_o     (rlast),
      .s_axi_rvalid_o    (rvalid),
      .s_axi_rready_i    (rready),
      .lookup_valid_o    (lookup_valid),
      .lookup_o          (lookup),
      .lookup_ready_i    (lookup_ready),
      .lookup_rsp_valid_i(lookup_rsp_valid),
      .lookup_rsp_i      (lookup_rsp),
      .pins_o            (pins),
      .dec_req_valid_o   (dec_req_valid),
      .dec_req_o         (dec_req),
      .dec_req_ready_i   (dec_req_ready),
      .dec_valid_i       (dec_valid),
      .dec_data_i        (dec_data),
      .dec_error_i       (dec_error),
      .dec_ready_o       (dec_ready),
      .power_idle_o      (read_idle),
      .count_o           (read_count),
      .irq_o             (read_irq)
  );

  // Staging stand-in
  logic                         decomp_idle;
  logic                         stage_req_valid;
  logic                         stage_req_ready;
  logic                         stage_rsp_valid;
  logic        [STAGE_BUFS-1:0] stage_hold;
  logic                         stage_rd_valid;
  int unsigned                  stage_countdown;
  bit                           stage_busy;

  kz_decomp u_decomp (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .req_valid_i      (dec_req_valid),
      .req_i            (dec_req),
      .req_ready_o      (dec_req_ready),
      .out_valid_o      (dec_valid),
      .out_data_o       (dec_data),
      .out_error_o      (dec_error),
      .out_ready_i      (dec_ready),
      .hot_rd_valid_o   (hot_rd_valid),
      .hot_rd_o         (hot_rd),
      .hot_rd_ready_i   (hot_rd_ready),
      .hot_rdata_valid_i(hot_rdata_valid),
      .hot_rdata_i      (hot_rdata),
      .hot_link_page_o  (hot_link_page),
      .hot_link_next_i  (hot_link_next),
      .stage_req_valid_o(stage_req_valid),
      .stage_req_o      (),
      .stage_req_ready_i(stage_req_ready),
      .stage_rsp_valid_i(stage_rsp_valid),
      .stage_rsp_error_i(1'b1),
      .stage_rsp_buf_i  (1'b0),
      .stage_hold_o     (stage_hold),
      .stage_rd_valid_o (stage_rd_valid),
      .stage_rd_o       (),
      .stage_rdata_i    ('0),
      .power_idle_o     (decomp_idle),
      .tier_evt_i       (tier_evt)
  );

  // Staging stand-in: these cases hold no cold copies, so every stage request
  // is answered as a fetch that failed its checks, after a random delay.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_req_ready <= 1'b0;
      stage_rsp_valid <= 1'b0;
      stage_busy = 0;
    end else begin
      stage_rsp_valid <= 1'b0;
      if (stage_busy) begin
        if (stage_countdown == 0) begin
          stage_rsp_valid <= 1'b1;
          stage_busy = 0;
        end else begin
          stage_countdown--;
        end
      end
      if (stage_req_valid && stage_req_ready) begin
        if (stage_busy) fail("stage request before the last one was answered");
        stage_busy      = 1;
        stage_countdown = $urandom_range(0, 12);
      end
      stage_req_ready <= $urandom_range(0, 3) != 0;
      if (stage_hold != '0 || stage_rd_valid)
        fail("staging buffer held or read after a failed fetch");
    end
  end

  // ==========================================================================
  // SCOREBOARD STATE
  // ==========================================================================
  int unsigned errors;
  int unsigned checks;

  function automatic void fail(input string message);
    errors++;
    $error("%0t: %s", $time, message);
  endfunction

  // ==========================================================================
  // MODEL
  // ==========================================================================
  class frame_c;
    int unsigned stream;
    int unsigned seq;
    int unsigned raw_len;
    int unsigned window;
    int unsigned pages[$];
    byte unsigned data[];
  endclass

  typedef struct {
    kz_tier_evt_e  kind;
    kz_frame_idx_t idx;
  } event_t;

  kz_tier_entry_t table_model    [FRAMES];
  int unsigned    free_model     [     $];
  event_t         events_expected[     $];
  int unsigned    retire_count   [FRAMES];
  int unsigned    decode_taken   [FRAMES];

  function automatic kz_frame_idx_t idx_of(input int unsigned stream, input int unsigned seq);
    return kz_frame_idx_t'((stream << SLOT_W) | (seq % (1 << SLOT_W)));
  endfunction

  function automatic bit pinned(input kz_frame_idx_t idx);
    return (pins[0].valid && pins[0].idx == idx) || (pins[1].valid && pins[1].idx == idx);
  endfunction

  function automatic kz_tier_entry_t hot_entry(input frame_c f);
    kz_tier_entry_t entry;
    kz_hot_loc_t    loc;
    entry          = '0;
    loc            = '0;
    loc.first_page = PAGE_W'(f.pages[0]);
    loc.last_page  = PAGE_W'(f.pages[f.pages.size()-1]);
    entry.state    = TIER_HOT;
    entry.seq      = SEQ_W'(f.seq);
    entry.raw_len  = RAW_LEN_W'(f.raw_len);
    entry.pages    = FRAME_PAGES_W'(f.pages.size());
    entry.loc      = loc;
    return entry;
  endfunction

  // An entry for a frame whose bytes are never read
  function automatic kz_tier_entry_t random_hot_entry(input int unsigned seq);
    kz_tier_entry_t entry;
    kz_hot_loc_t    loc;
    int unsigned    raw_len;
    raw_len        = $urandom_range(4, FRAME_LIMIT_MAX);
    entry          = '0;
    loc            = '0;
    loc.first_page = PAGE_W'($urandom);
    loc.last_page  = PAGE_W'($urandom);
    entry.state    = TIER_HOT;
    entry.seq      = SEQ_W'(seq);
    entry.raw_len  = RAW_LEN_W'(raw_len);
    entry.pages    = FRAME_PAGES_W'((HDR_BYTES + raw_len + PAGE_BYTES - 1) / PAGE_BYTES);
    entry.loc      = loc;
    return entry;
  endfunction

  function automatic kz_tier_entry_t cold_entry(input kz_tier_entry_t hot);
    kz_tier_entry_t entry;
    entry       = hot;
    entry.state = TIER_COLD;
    entry.loc   = COLD_BLOCK_W'($urandom_range(0, COLD_BLOCKS_USED - 1));
    return entry;
  endfunction

  function automatic frame_c make_frame(input int unsigned stream, input int unsigned seq,
                                        input int unsigned raw_len, input int unsigned pages[$]);
    frame_c f;
    f         = new();
    f.stream  = stream;
    f.seq     = seq;
    f.raw_len = raw_len;
    f.window  = $urandom_range(0, 2);
    f.pages   = pages;
    f.data    = new[raw_len];
    foreach (f.data[k]) f.data[k] = 8'($urandom);
    return f;
  endfunction

  function automatic logic [31:0] crc32(input byte unsigned data[]);
    logic [31:0] state;
    state = '1;
    foreach (data[k]) begin
      state ^= 32'(data[k]);
      repeat (8) state = state[0] ? (state >> 1) ^ 32'hEDB8_8320 : state >> 1;
    end
    return ~state;
  endfunction

  // Header and payload as the interface specification lays them out
  function automatic void frame_image(input frame_c f, output byte unsigned image[]);
    logic [31:0] crc;
    crc   = crc32(f.data);
    image = new[HDR_BYTES + f.raw_len];
    foreach (image[k]) image[k] = 8'h00;
    image[0]  = HDR_MAGIC[7:0];
    image[1]  = HDR_MAGIC[15:8];
    image[2]  = 8'(f.stream | (32'(MODE_RAW) << 6));
    image[3]  = 8'(f.window);
    image[4]  = 8'(f.seq);
    image[5]  = 8'(f.seq >> 8);
    image[6]  = 8'(f.raw_len);
    image[7]  = 8'(f.raw_len >> 8);
    image[16] = 8'(f.raw_len);
    image[17] = 8'(f.raw_len >> 8);
    for (int k = 0; k < 4; k++) begin
      image[8+k]  = f.data[k];
      image[20+k] = crc[8*k+:8];
    end
    foreach (f.data[k]) image[HDR_BYTES+k] = f.data[k];
  endfunction

  function automatic void model_reset();
    foreach (table_model[i]) begin
      table_model[i]  = '0;
      retire_count[i] = 0;
      decode_taken[i] = 0;
    end
    free_model.delete();
    for (int p = 0; p < PAGES; p++) free_model.push_back(p);
    events_expected.delete();
  endfunction

  // ==========================================================================
  // TABLE DRIVERS
  // ==========================================================================
  initial begin
    commit_valid = 1'b0;
    commit       = '0;
    upd_valid    = 1'b0;
    upd_idx      = '0;
    upd_entry    = '0;
    dir_valid    = 1'b0;
    dir_idx      = '0;
  end

  task automatic commit_entry(input kz_frame_idx_t idx, input kz_tier_entry_t entry);
    @(posedge clk);
    commit_valid <= 1'b1;
    commit.idx   <= idx;
    commit.entry <= entry;
    do @(posedge clk); while (!(commit_valid && commit_ready));
    commit_valid <= 1'b0;
  endtask

  task automatic update_entry(input kz_frame_idx_t idx, input kz_tier_entry_t entry);
    @(posedge clk);
    upd_valid <= 1'b1;
    upd_idx   <= idx;
    upd_entry <= entry;
    do @(posedge clk); while (!(upd_valid && upd_ready));
    upd_valid <= 1'b0;
  endtask

  task automatic dir_read(input kz_frame_idx_t idx, output kz_tier_entry_t entry);
    @(posedge clk);
    dir_valid <= 1'b1;
    dir_idx   <= idx;
    @(posedge clk);
    dir_valid <= 1'b0;
    while (!dir_rsp_valid) @(posedge clk);
    entry = dir_rsp;
  endtask

  // ==========================================================================
  // HOT TIER DRIVERS
  // ==========================================================================
  initial begin
    resv_valid     = 1'b0;
    resv_pages     = '0;
    alloc_valid    = 1'b0;
    alloc_has_prev = 1'b0;
    alloc_prev     = '0;
    wr_valid       = 1'b0;
    wr             = '0;
    free_valid     = 1'b0;
    free_request   = '0;
  end

  task automatic reserve(input int unsigned pages);
    int unsigned chunk;
    while (pages > 0) begin
      chunk = (pages > RESV_CHUNK) ? RESV_CHUNK : pages;
      @(posedge clk);
      resv_valid <= 1'b1;
      resv_pages <= FRAME_PAGES_W'(chunk);
      pages -= chunk;
    end
    @(posedge clk);
    resv_valid <= 1'b0;
  endtask

  task automatic allocate(input bit has_prev, input int unsigned prev, output int unsigned page);
    int unsigned expected;
    @(posedge clk);
    alloc_valid    <= 1'b1;
    alloc_has_prev <= has_prev;
    alloc_prev     <= PAGE_W'(prev);
    do @(posedge clk); while (!(alloc_valid && alloc_ready));
    alloc_valid <= 1'b0;
    page     = 32'(alloc_page);
    expected = free_model.pop_front();
    checks++;
    if (page != expected)
      fail($sformatf("allocated page %0d, free list model gives %0d", page, expected));
  endtask

  task automatic free_chain(input int unsigned chain[$]);
    @(posedge clk);
    free_valid              <= 1'b1;
    free_request.first_page <= PAGE_W'(chain[0]);
    free_request.last_page  <= PAGE_W'(chain[chain.size()-1]);
    free_request.pages      <= FRAME_PAGES_W'(chain.size());
    do @(posedge clk); while (!(free_valid && free_ready));
    free_valid <= 1'b0;
    foreach (chain[k]) free_model.push_back(chain[k]);
  endtask

  task automatic write_frame(input frame_c f);
    byte unsigned image[];
    logic [WORD_W-1:0] word;
    int unsigned words;
    frame_image(f, image);
    words = (image.size() + WORD_BYTES - 1) / WORD_BYTES;
    for (int w = 0; w < words; w++) begin
      word = '0;
      for (int b = 0; b < WORD_BYTES; b++) begin
        if (w * WORD_BYTES + b < image.size()) word[8*b+:8] = image[w*WORD_BYTES+b];
      end
      @(posedge clk);
      wr_valid <= 1'b1;
      wr.page  <= PAGE_W'(f.pages[w/PAGE_WORDS]);
      wr.word  <= PAGE_WORD_W'(w % PAGE_WORDS);
      wr.data  <= word;
      wr.mask  <= '1;
    end
    @(posedge clk);
    wr_valid <= 1'b0;
  endtask

  // ==========================================================================
  // AXI READ MASTER
  // ==========================================================================
  typedef struct {
    logic [S_ID_W-1:0]   id;
    logic [S_ADDR_W-1:0] addr;
    logic [7:0]          len;
    logic [2:0]          size;
    logic [1:0]          burst;
  } burst_t;

  typedef struct {
    logic [S_ID_W-1:0]   id;
    logic [S_DATA_W-1:0] data;
    logic [1:0]          resp;
    logic                last;
    logic [S_DATA_W-1:0] stale;      // what the retired frame holds in these lanes
    bit                  has_stale;
  } beat_t;

  beat_t           r_expect              [$];
  bit              r_hold;
  int unsigned     r_stall_percent;
  int unsigned     beats_seen;
  int unsigned     stale_beats;
  int unsigned     error_bursts_expected;
  int unsigned     error_bursts_counted;
  longint unsigned last_beat_cycle;

  initial begin
    arvalid = 1'b0;
    arid    = '0;
    araddr  = '0;
    arlen   = '0;
    arsize  = '0;
    arburst = '0;
  end

  function automatic burst_t make_burst(input int unsigned stream, input int unsigned seq,
                                        input int unsigned offset, input int unsigned len);
    burst_t b;
    b.id    = S_ID_W'($urandom);
    b.addr  = S_ADDR_W'((stream << 26) | (seq << OFFSET_W) | offset);
    b.len   = 8'(len);
    b.size  = 3'd2;
    b.burst = AXI_BURST_INCR;
    return b;
  endfunction

  // Expected beats by the rules of Host reads, for the entry in force at the
  // lookup and the frame whose bytes its pages hold
  function automatic void expect_burst(input burst_t b, input kz_tier_entry_t entry,
                                       input frame_c f, input frame_c stale);
    int unsigned seq;
    int unsigned offset;
    int unsigned bytes;
    int unsigned aligned;
    int unsigned start;
    int unsigned stop;
    bit          served;
    bit          ok;
    bit          any_error;
    beat_t       beat;

    seq = 32'(b.addr[OFFSET_W+:SEQ_W]);
    offset = 32'(b.addr[OFFSET_W-1:0]);
    // A COLD entry is served too, but every fetch of the stand-in fails.
    served    = (entry.state inside {TIER_HOT, TIER_MIGRATING, TIER_FAULTED}) && (32'(entry.seq) == seq)
             && (b.burst == AXI_BURST_INCR) && (b.size <= 3'd2);
    bytes = 1 << b.size;
    aligned = offset - (offset % bytes);
    any_error = 0;
    if (served && f == null) $fatal(1, "served burst without its frame");

    for (int i = 0; i <= b.len; i++) begin
      start = (i == 0) ? offset : aligned + i * bytes;
      stop  = start - (start % bytes) + bytes;
      ok    = served;
      for (int o = start; o < stop; o++) if (o >= entry.raw_len) ok = 0;
      beat.id        = b.id;
      beat.last      = i == 32'(b.len);
      beat.resp      = ok ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
      beat.data      = '0;
      beat.stale     = '0;
      beat.has_stale = ok && stale != null;
      if (ok) begin
        for (int o = start; o < stop; o++) begin
          beat.data[8*(o%4)+:8] = f.data[o];
          if (stale != null) beat.stale[8*(o%4)+:8] = stale.data[o];
        end
      end
      any_error |= !ok;
      r_expect.push_back(beat);
    end
    if (any_error) error_bursts_expected++;
  endfunction

  task automatic send_ar(input burst_t b);
    @(posedge clk);
    arvalid <= 1'b1;
    arid    <= b.id;
    araddr  <= b.addr;
    arlen   <= b.len;
    arsize  <= b.size;
    arburst <= b.burst;
    do @(posedge clk); while (!(arvalid && arready));
    arvalid <= 1'b0;
  endtask

  always @(posedge clk or negedge rst_n) begin
    beat_t expected;
    if (!rst_n) begin
      rready <= 1'b0;
    end else begin
      if (rvalid && rready) begin
        beats_seen++;
        if (rlast) last_beat_cycle = cycle;
        if (r_expect.size() == 0) begin
          fail("R beat without a burst");
        end else begin
          expected = r_expect.pop_front();
          checks++;
          if (rid !== expected.id || rresp !== expected.resp || rlast !== expected.last
              || rdata !== expected.data) begin
            if (expected.has_stale && rresp === AXI_RESP_OKAY && rdata === expected.stale) begin
              stale_beats++;
            end
            fail($sformatf(
                 "R beat id %0h resp %0d last %0d data %08h, expected id %0h resp %0d last %0d data %08h%s",
                 rid,
                 rresp,
                 rlast,
                 rdata,
                 expected.id,
                 expected.resp,
                 expected.last,
                 expected.data,
                 (expected.has_stale && rdata === expected.stale) ? " (retired frame's bytes)" : ""
                 ));
          end
        end
      end
      rready <= !r_hold && ($urandom_range(0, 99) >= r_stall_percent);
    end
  end

  // ==========================================================================
  // MONITORS
  // ==========================================================================
  longint unsigned ar_present_cycle;
  longint unsigned lookup_present_cycle;
  longint unsigned lookup_grant_cycle;
  longint unsigned commit_present_cycle;
  longint unsigned commit_done_cycle;
  int unsigned     lookup_grants;
  kz_tier_entry_t  lookup_answer;
  logic            arvalid_prev;
  logic            lookup_valid_prev;
  logic            commit_valid_prev;

  always @(posedge clk) begin
    event_t expected;
    if (!rst_n || !tier_init_done) begin
      arvalid_prev      = 1'b0;
      lookup_valid_prev = 1'b0;
      commit_valid_prev = 1'b0;
    end else begin
      // table events against the rules of the commit and the update
      if (tier_evt.valid) begin
        if (tier_evt.kind == TIER_EVT_RETIRE) retire_count[tier_evt.idx]++;
        checks++;
        if (events_expected.size() == 0) begin
          fail($sformatf("event %0d of index %0d not expected", tier_evt.kind, tier_evt.idx));
        end else begin
          expected = events_expected.pop_front();
          if (tier_evt.kind != expected.kind || tier_evt.idx != expected.idx) begin
            fail($sformatf(
                 "event %0d of index %0d, expected %0d of index %0d",
                 tier_evt.kind,
                 tier_evt.idx,
                 expected.kind,
                 expected.idx
                 ));
          end
        end
      end

      if (commit_valid && commit_ready) begin
        commit_done_cycle = cycle;
        checks++;
        if (pinned(commit.idx)) fail($sformatf("commit wrote pinned index %0d", commit.idx));
        if (table_model[commit.idx].state != TIER_EMPTY) begin
          events_expected.push_back('{TIER_EVT_RETIRE, commit.idx});
        end
        table_model[commit.idx] = commit.entry;
      end

      if (upd_valid && upd_ready) begin
        if (upd_entry.state == TIER_COLD) events_expected.push_back('{TIER_EVT_SWAP, upd_idx});
        if (upd_entry.state == TIER_EMPTY) events_expected.push_back('{TIER_EVT_EVICT, upd_idx});
        table_model[upd_idx] = upd_entry;
      end

      // request timing for the races
      if (arvalid && !arvalid_prev) ar_present_cycle = cycle;
      if (lookup_valid && !lookup_valid_prev) lookup_present_cycle = cycle;
      if (commit_valid && !commit_valid_prev) commit_present_cycle = cycle;
      if (lookup_valid && lookup_ready) begin
        lookup_grant_cycle = cycle;
        lookup_grants++;
      end
      if (lookup_rsp_valid) lookup_answer = lookup_rsp;
      if (dec_req_valid && dec_req_ready) decode_taken[dec_req.idx]++;
      if (read_count.read_error) error_bursts_counted++;

      arvalid_prev      = arvalid;
      lookup_valid_prev = lookup_valid;
      commit_valid_prev = commit_valid;
    end
  end

  initial begin
    #1;
    forever begin
      @(posedge clk);
      if (cycle > 64'(WATCHDOG_CYCLES)) $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // ==========================================================================
  // COMMON STEPS
  // ==========================================================================
  task automatic reset_dut();
    r_hold = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    model_reset();
    r_expect.delete();
    error_bursts_expected = 0;
    error_bursts_counted  = 0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    wait (tier_init_done);
    repeat (2) @(posedge clk);
  endtask

  task automatic settle();
    repeat (4) @(posedge clk);
    checks++;
    if (events_expected.size() != 0) begin
      fail($sformatf("%0d table events missing", events_expected.size()));
      events_expected.delete();
    end
  endtask

  task automatic wait_reads();
    while (r_expect.size() > 0) @(posedge clk);
    settle();
    checks++;
    if (error_bursts_counted != error_bursts_expected) begin
      fail(
          $sformatf(
          "%0d read error bursts counted, %0d expected", error_bursts_counted, error_bursts_expected
          ));
      error_bursts_counted = error_bursts_expected;
    end
  endtask

  // ==========================================================================
  // C5: COMMIT AND LOOKUP ON A COLD ENTRY
  // ==========================================================================
  int unsigned lookup_latency;
  int unsigned races_commit_first;
  int unsigned races_lookup_first;

  task automatic calibrate();
    burst_t b;
    b = make_burst(STREAMS - 1, 0, 0, 0);
    expect_burst(b, table_model[idx_of(STREAMS-1, 0)], null, null);
    send_ar(b);
    wait_reads();
    lookup_latency = int'(lookup_present_cycle - ar_present_cycle);
    checks++;
    if (lookup_latency == 0 || lookup_latency > 4) begin
      fail($sformatf("lookup %0d cycles after its AR", lookup_latency));
      lookup_latency = 1;
    end
  endtask

  task automatic race(input int offset, input int unsigned beats);
    int unsigned    stream;
    int unsigned    seq;
    int unsigned    next_seq;
    kz_frame_idx_t  idx;
    kz_tier_entry_t hot;
    kz_tier_entry_t cold;
    kz_tier_entry_t next;
    kz_tier_entry_t dir_during;
    kz_tier_entry_t dir_after;
    burst_t         b;
    bit             commit_first;
    bit             commit_first_seen;
    bit             pin_held;
    bit             commit_waiting;
    int unsigned    grants_before;
    int unsigned    retires_before;
    int             measured;
    int             commit_delay;

    do begin
      stream = $urandom_range(0, STREAMS - 2);
      seq    = $urandom_range(0, (1 << SEQ_W) - 1);
      idx    = idx_of(stream, seq);
    end while (table_model[idx].state != TIER_EMPTY);

    // frame committed, then moved to the cold tier
    hot = random_hot_entry(seq);
    commit_entry(idx, hot);
    cold = cold_entry(hot);
    update_entry(idx, cold);
    settle();

    // The entry's next frame comes one or more slot rounds later.
    next_seq = (seq + (1 << SLOT_W) * $urandom_range(1, 3)) % (1 << SEQ_W);
    next = random_hot_entry(next_seq);

    // A commit presented in the lookup's cycle or before wins the port, since
    // it has the higher priority and its write holds the port one more cycle.
    commit_first = offset <= 0;
    b = make_burst(stream, seq, 0, beats - 1);
    expect_burst(b, commit_first ? next : cold, null, null);

    grants_before  = lookup_grants;
    retires_before = retire_count[idx];
    commit_delay   = RACE_LEAD - 1 + int'(lookup_latency) + offset;
    r_hold         = 1'b1;
    fork
      begin
        repeat (RACE_LEAD - 1) @(posedge clk);
        send_ar(b);
      end
      begin
        repeat (commit_delay) @(posedge clk);
        commit_entry(idx, next);
      end
      begin
        while (lookup_grants == grants_before) @(posedge clk);
        repeat ($urandom_range(8, 40)) @(posedge clk);
        pin_held       = pinned(idx);
        commit_waiting = commit_valid;
        dir_read(idx, dir_during);
        r_hold = 1'b0;
      end
    join
    wait_reads();
    dir_read(idx, dir_after);

    measured          = int'(commit_present_cycle) - int'(lookup_present_cycle);
    commit_first_seen = commit_done_cycle < lookup_grant_cycle;
    checks++;
    if (measured != offset)
      fail($sformatf("commit %0d cycles from the lookup, not %0d", measured, offset));
    if (commit_first_seen) begin
      races_commit_first++;
      if (lookup_answer !== next) fail("lookup after the commit did not see the new entry");
      if (dir_during !== next) fail("directory read after the commit did not see the new entry");
    end else begin
      races_lookup_first++;
      if (lookup_answer !== cold) fail("lookup ahead of the commit did not see the COLD entry");
      if (!pin_held) fail("no pin held by the burst that hit the COLD entry");
      if (!commit_waiting) fail("commit done while the burst that hit the entry was running");
      if (commit_done_cycle <= last_beat_cycle) begin
        fail($sformatf(
             "commit done at cycle %0d, pinned burst ended at %0d",
             commit_done_cycle,
             last_beat_cycle
             ));
      end
      if (dir_during !== cold) fail("directory read during the burst did not show the COLD entry");
    end
    if (commit_first_seen != commit_first) begin
      fail($sformatf("offset %0d: order differs from the port priority", offset));
    end
    if (dir_after !== next) fail("entry after the race is not the committed one");
    if (retire_count[idx] - retires_before != 1) begin
      fail($sformatf("%0d RETIRE events for one commit", retire_count[idx] - retires_before));
    end
  endtask

  task automatic case_c5();
    int offsets[$];
    calibrate();

    r_stall_percent = 0;
    for (int offset = OFFSET_MIN; offset <= OFFSET_MAX; offset++) race(offset, 8);

    for (int offset = OFFSET_MIN; offset <= OFFSET_MAX; offset++) offsets.push_back(offset);
    offsets.shuffle();
    foreach (offsets[k]) begin
      r_stall_percent = $urandom_range(0, 50);
      race(offsets[k], $urandom_range(1, 16));
    end
    r_stall_percent = 0;
    $display("tb: C5 races, commit first %0d, lookup first %0d", races_commit_first,
             races_lookup_first);
  endtask

  // ==========================================================================
  // C6: RESUME STATE OVER A REPEATED SEQUENCE
  // ==========================================================================
  int unsigned c6_stale_beats[2];

  task automatic case_c6(input bit same_first_page);
    frame_c        old_frame;
    frame_c        new_frame;
    frame_c        busy;
    int unsigned   picked         [$];
    int unsigned   chain          [$];
    int unsigned   page;
    int unsigned   page_a;
    int unsigned   page_b;
    int unsigned   page_c;
    int unsigned   page_d;
    int unsigned   stream;
    int unsigned   busy_stream;
    int unsigned   seq;
    int unsigned   raw_len;
    int unsigned   cut;
    int unsigned   stop;
    int unsigned   taken_before;
    int unsigned   retires_before;
    int unsigned   stale_before;
    kz_frame_idx_t idx;
    kz_frame_idx_t busy_idx;
    burst_t        b;

    reset_dut();
    r_stall_percent = $urandom_range(0, 40);

    // four pages in a random place, A and B for F, C for F', D for the busy frame
    while (picked.size() < 4) begin
      page = $urandom_range(0, PAGES - 1);
      if (!(page inside {picked})) picked.push_back(page);
    end
    page_a = picked[0];
    page_b = picked[1];
    page_c = picked[2];
    page_d = picked[3];

    // every page taken, then the chosen ones handed back in order
    reserve(PAGES);
    repeat (PAGES) allocate(1'b0, 0, page);
    free_chain('{page_a});
    free_chain('{page_b});
    free_chain('{page_d});
    reserve(3);
    allocate(1'b0, 0, page);
    allocate(1'b1, page_a, page);
    allocate(1'b0, 0, page);

    stream = $urandom_range(0, STREAMS - 1);
    do busy_stream = $urandom_range(0, STREAMS - 1); while (busy_stream == stream);
    seq = $urandom_range(0, (1 << SEQ_W) - 1);
    raw_len = $urandom_range(300, 2 * PAGE_BYTES - HDR_BYTES);
    idx = idx_of(stream, seq);
    old_frame = make_frame(stream, seq, raw_len, '{page_a, page_b});
    busy = make_frame(
        busy_stream,
        $urandom_range(
            0, (1 << SEQ_W) - 1
        ),
        $urandom_range(
            128, PAGE_BYTES - HDR_BYTES
        ),
        '{page_d}
    );
    busy_idx = idx_of(busy.stream, busy.seq);
    write_frame(old_frame);
    write_frame(busy);
    commit_entry(idx, hot_entry(old_frame));
    commit_entry(busy_idx, hot_entry(busy));
    settle();

    // The first read of F waits behind the busy frame's decode while F goes
    // COLD, so its SWAP event comes before the decoder takes F up.
    cut          = 4 * $urandom_range(10, 50);
    taken_before = decode_taken[idx];
    r_hold       = 1'b1;
    b            = make_burst(busy.stream, busy.seq, 0, 31);
    expect_burst(b, hot_entry(busy), busy, null);
    send_ar(b);
    b = make_burst(stream, seq, 0, cut / 4 - 1);
    expect_burst(b, hot_entry(old_frame), old_frame, null);
    send_ar(b);
    while (decode_taken[idx] == taken_before) @(posedge clk);
    update_entry(idx, cold_entry(hot_entry(old_frame)));
    settle();
    checks++;
    if (!(u_decomp.pend_valid_q && u_decomp.pend_q.idx == idx)) begin
      fail("decode of F started before its SWAP event, so the case is not set up");
    end
    r_hold = 1'b0;
    wait_reads();

    // The SWAP reached the request while it waited, so its decode leaves no
    // resume state on F.
    checks++;
    if (u_decomp.tag_valid_q && u_decomp.tag_idx_q == idx && u_decomp.tag_seq_q == SEQ_W'(seq)) begin
      fail("decoder holds resume state on F after a SWAP that came while its read waited");
    end

    // migration frees F's pages once no pin holds it, and F' reuses them
    while (pinned(idx)) @(posedge clk);
    free_chain(old_frame.pages);
    free_chain('{page_c});
    reserve(3);
    if (same_first_page) begin
      allocate(1'b0, 0, page);
      allocate(1'b0, 0, page);
      allocate(1'b1, page_a, page);
      chain = '{page_a, page_c};
    end else begin
      allocate(1'b0, 0, page);
      allocate(1'b0, 0, page);
      allocate(1'b1, page_b, page);
      chain = '{page_b, page_c};
    end
    new_frame = make_frame(stream, seq, raw_len, chain);
    foreach (new_frame.data[k]) new_frame.data[k] = old_frame.data[k] ^ 8'($urandom_range(1, 255));
    write_frame(new_frame);
    retires_before = retire_count[idx];
    commit_entry(idx, hot_entry(new_frame));
    settle();
    checks++;
    if (retire_count[idx] - retires_before != 1) begin
      fail($sformatf("%0d RETIRE events for the commit of F'", retire_count[idx] - retires_before));
    end

    // read on from where the first read stopped, then the whole frame
    stop         = raw_len - raw_len % 4;
    stale_before = stale_beats;
    b            = make_burst(stream, seq, cut, (stop - cut) / 4 - 1);
    expect_burst(b, hot_entry(new_frame), new_frame, old_frame);
    send_ar(b);
    wait_reads();
    b = make_burst(stream, seq, 0, stop / 4 - 1);
    expect_burst(b, hot_entry(new_frame), new_frame, old_frame);
    send_ar(b);
    wait_reads();

    c6_stale_beats[same_first_page] = stale_beats - stale_before;
    $display("tb: C6 %s first page, F pages %0d %0d, F' pages %0d %0d, cut at %0d, %0d beats of F",
             same_first_page ? "same" : "other", page_a, page_b, chain[0], chain[1], cut,
             c6_stale_beats[same_first_page]);
  endtask

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  initial begin
    errors                = 0;
    checks                = 0;
    r_hold                = 1'b0;
    r_stall_percent       = 0;
    beats_seen            = 0;
    stale_beats           = 0;
    lookup_grants         = 0;
    races_commit_first    = 0;
    races_lookup_first    = 0;
    error_bursts_expected = 0;
    error_bursts_counted  = 0;
    rst_n                 = 1'b0;
    model_reset();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    wait (tier_init_done);
    repeat (2) @(posedge clk);

    case_c5();
    case_c6(1'b1);
    case_c6(1'b0);

    $display("tb: %0d beats, %0d checks, %0d errors", beats_seen, checks, errors);
    if (errors == 0) $display("PASS tier_cases");
    else $error("tb: FAIL");
    $finish;
  end

endmodule
