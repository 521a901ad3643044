module tb;
  import kz_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam real THROUGHPUT_TARGET = 0.95;
  localparam int unsigned FRAME_BYTES_MAX = 4096;
  localparam int unsigned BAD_KINDS = 6;  // magic, stream, sequence, raw length, mode, payload length
  localparam int unsigned BAD_PAGES = 7;  // coded frames only
  localparam int unsigned BAD_TS_LENGTH = 8;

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
  logic                            tier_init_done;
  logic                            port_block;

  logic           [    S_ID_W-1:0] awid;
  logic           [  S_ADDR_W-1:0] awaddr;
  logic           [           7:0] awlen;
  logic           [           2:0] awsize;
  logic           [           1:0] awburst;
  logic                            awvalid;
  logic                            awready;
  logic           [  S_DATA_W-1:0] wdata;
  logic           [  S_STRB_W-1:0] wstrb;
  logic                            wlast;
  logic                            wvalid;
  logic                            wready;
  logic           [    S_ID_W-1:0] bid;
  logic           [           1:0] bresp;
  logic                            bvalid;
  logic                            bready;
  logic           [    S_ID_W-1:0] arid;
  logic           [  S_ADDR_W-1:0] araddr;
  logic           [           7:0] arlen;
  logic           [           2:0] arsize;
  logic           [           1:0] arburst;
  logic                            arvalid;
  logic                            arready;
  logic           [    S_ID_W-1:0] rid;
  logic           [  S_DATA_W-1:0] rdata;
  logic           [           1:0] rresp;
  logic                            rlast;
  logic                            rvalid;
  logic                            rready;

  logic                            commit_valid;
  kz_commit_t                      commit;
  logic                            commit_ready;
  logic                            check_valid;
  kz_frame_idx_t                   check_idx;
  logic                            check_ready;
  logic                            check_rsp_valid;
  kz_tier_entry_t                  check_rsp;
  logic                            hotq_nonempty;
  logic                            lookup_valid;
  kz_lookup_t                      lookup;
  logic                            lookup_ready;
  logic                            lookup_rsp_valid;
  kz_tier_entry_t                  lookup_rsp;
  kz_pin_t        [           1:0] pins;
  logic                            head_valid;
  kz_frame_idx_t                   head_idx;
  logic                            upd_valid;
  kz_frame_idx_t                   upd_idx;
  kz_tier_entry_t                  upd_entry;
  logic                            upd_ready;
  kz_tier_evt_t                    tier_evt;

  logic                            dec_req_valid;
  kz_dec_req_t                     dec_req;
  logic                            dec_req_ready;
  logic                            dec_valid;
  logic           [           7:0] dec_data;
  logic                            dec_error;
  logic                            dec_ready;
  logic                            hot_rd_valid;
  kz_hot_rd_t                      hot_rd;
  logic                            hot_rd_ready;
  logic                            hot_rdata_valid;
  logic           [    WORD_W-1:0] hot_rdata;
  logic           [    PAGE_W-1:0] hot_link_page;
  logic           [    PAGE_W-1:0] hot_link_next;
  logic                            read_idle;
  kz_count_t                       read_count;
  kz_irq_t                         read_irq;

  logic                            decomp_idle;
  logic                            stage_req_valid;
  kz_stage_req_t                   stage_req;
  logic                            stage_req_ready;
  logic                            stage_rsp_valid;
  logic                            stage_rsp_error;
  logic                            stage_rsp_buf;
  logic           [STAGE_BUFS-1:0] stage_hold;
  logic                            stage_rd_valid;
  kz_stage_rd_t                    stage_rd;
  logic           [    WORD_W-1:0] stage_rdata;

  kz_tier u_tier (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .init_done_o         (tier_init_done),
      .commit_valid_i      (commit_valid),
      .commit_i            (commit),
      .commit_ready_o      (commit_ready),
      .check_valid_i       (check_valid),
      .check_idx_i         (check_idx),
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
      .dir_valid_i         (1'b0),
      .dir_idx_i           ('0),
      .dir_rsp_valid_o     (),
      .dir_rsp_o           (),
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
      .port_block_i      (port_block),
      .s_axi_awid_i      (awid),
      .s_axi_awaddr_i    (awaddr),
      .s_axi_awlen_i     (awlen),
      .s_axi_awsize_i    (awsize),
      .s_axi_awburst_i   (awburst),
      .s_axi_awvalid_i   (awvalid),
      .s_axi_awready_o   (awready),
      .s_axi_wdata_i     (wdata),
      .s_axi_wstrb_i     (wstrb),
      .s_axi_wlast_i     (wlast),
      .s_axi_wvalid_i    (wvalid),
      .s_axi_wready_o    (wready),
      .s_axi_bid_o       (bid),
      .s_axi_bresp_o     (bresp),
      .s_axi_bvalid_o    (bvalid),
      .s_axi_bready_i    (bready),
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
      .stage_req_o      (stage_req),
      .stage_req_ready_i(stage_req_ready),
      .stage_rsp_valid_i(stage_rsp_valid),
      .stage_rsp_error_i(stage_rsp_error),
      .stage_rsp_buf_i  (stage_rsp_buf),
      .stage_hold_o     (stage_hold),
      .stage_rd_valid_o (stage_rd_valid),
      .stage_rd_o       (stage_rd),
      .stage_rdata_i    (stage_rdata),
      .power_idle_o     (decomp_idle),
      .tier_evt_i       (tier_evt)
  );

  hot_model u_hot (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .rd_valid_i   (hot_rd_valid),
      .rd_i         (hot_rd),
      .rd_ready_o   (hot_rd_ready),
      .rdata_valid_o(hot_rdata_valid),
      .rdata_o      (hot_rdata),
      .link_page_i  (hot_link_page),
      .link_next_o  (hot_link_next)
  );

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
  // FRAME MODEL
  // ==========================================================================
  class frame_c;
    int unsigned stream;
    int unsigned seq;
    int unsigned raw_len;
    kz_tier_state_e state;
    int unsigned pages[$];
    byte unsigned data[];
    int unsigned bad;  // zero for a good header, else the field written wrong
    int unsigned mode;
    int unsigned fault_pos;  // first error byte of a broken payload, else the raw length
    int unsigned payload_len;
    string fault;
    byte unsigned image[];  // header and payload, as the cold copy holds them
    bit cold_bad;  // every cold fetch of the frame fails a check
  endclass

  frame_c      frames      [ FRAMES];
  int unsigned free_pages  [      $];
  int unsigned parked_pages[      $];  // pages of a frame still read after its swap
  int unsigned next_seq    [STREAMS];

  function automatic kz_frame_idx_t idx_of(input int unsigned stream, input int unsigned seq);
    return kz_frame_idx_t'((stream << SLOT_W) | (seq % (1 << SLOT_W)));
  endfunction

  function automatic kz_tier_entry_t entry_of(input frame_c f);
    kz_tier_entry_t e;
    kz_hot_loc_t    loc;
    e         = '0;
    loc       = '0;
    e.state   = f.state;
    e.seq     = SEQ_W'(f.seq);
    e.raw_len = RAW_LEN_W'(f.raw_len);
    e.pages   = FRAME_PAGES_W'(f.pages.size());
    if (f.state == TIER_COLD) begin
      e.loc = COLD_BLOCK_W'(f.seq * 7);
    end else begin
      loc.first_page = PAGE_W'(f.pages[0]);
      loc.last_page  = PAGE_W'(f.pages[f.pages.size()-1]);
      e.loc          = loc;
    end
    return e;
  endfunction

  function automatic bit is_hot_state(input kz_tier_state_e state);
    return state inside {TIER_HOT, TIER_MIGRATING, TIER_FAULTED};
  endfunction

  // A COLD frame is served from its cold copy unless its fetch fails.
  function automatic bit is_served(input frame_c f);
    return is_hot_state(f.state) || (f.state == TIER_COLD && !f.cold_bad);
  endfunction

  function automatic void model_reset();
    for (int i = 0; i < FRAMES; i++) frames[i] = null;
    free_pages.delete();
    parked_pages.delete();
    for (int p = 0; p < PAGES; p++) free_pages.push_back(p);
    for (int s = 0; s < STREAMS; s++) next_seq[s] = 0;
  endfunction

  // Header bytes as the interface specification lays them out
  function automatic void write_frame_bytes(input frame_c f);
    byte unsigned image[];
    int unsigned mode;
    int unsigned magic;
    int unsigned stream;
    int unsigned seq;
    int unsigned raw_len;
    int unsigned payload_len;
    int unsigned window;

    image       = new[HDR_BYTES + f.raw_len];
    window      = $urandom_range(0, 2);
    magic       = 16'h5A4B;
    stream      = f.stream;
    mode        = 0;
    seq         = f.seq;
    raw_len     = f.raw_len;
    payload_len = f.raw_len;
    case (f.bad)
      1: magic = 16'h5A4C;
      2: stream = (f.stream + 1) % STREAMS;
      3: seq = (f.seq + 1) % (1 << SEQ_W);
      4: raw_len = f.raw_len + 1;
      5: begin
        mode   = 1;
        window = 3;
      end
      6: payload_len = f.raw_len - 1;
      default: ;
    endcase
    image[0] = magic[7:0];
    image[1] = magic[15:8];
    image[2] = 8'(stream | (mode << 6));
    image[3] = 8'(window);
    image[4] = seq[7:0];
    image[5] = 8'(seq >> 8);
    image[6] = raw_len[7:0];
    image[7] = raw_len[15:8];
    for (int k = 0; k < 4; k++) image[8+k] = f.data[k];
    for (int k = 12; k < 16; k++) image[k] = 8'h00;
    image[16] = payload_len[7:0];
    image[17] = payload_len[15:8];
    image[18] = 8'h00;
    image[19] = 8'h00;
    for (int k = 20; k < 24; k++) image[k] = 8'($urandom);
    for (int k = 0; k < f.raw_len; k++) image[HDR_BYTES+k] = f.data[k];
    write_image(f, image);
  endfunction

  function automatic void write_image(input frame_c f, input byte unsigned image[]);
    f.image = image;
    for (int k = 0; k < image.size(); k++) begin
      u_hot.write_byte(f.pages[k/PAGE_BYTES], k % PAGE_BYTES, image[k]);
    end
    for (int k = 0; k + 1 < f.pages.size(); k++) begin
      u_hot.set_link(f.pages[k], f.pages[k+1]);
    end
    u_hot.set_link(f.pages[f.pages.size()-1], $urandom_range(0, PAGES - 1));
  endfunction

  // ==========================================================================
  // TIER TABLE DRIVERS
  // ==========================================================================
  longint unsigned commit_done_cycle;
  int unsigned     retire_events;

  initial begin
    commit_valid = 1'b0;
    commit       = '0;
    upd_valid    = 1'b0;
    upd_idx      = '0;
    upd_entry    = '0;
  end

  task automatic commit_entry(input kz_frame_idx_t idx, input kz_tier_entry_t entry);
    @(posedge clk);
    commit_valid <= 1'b1;
    commit.idx   <= idx;
    commit.entry <= entry;
    do @(posedge clk); while (!(commit_valid && commit_ready));
    commit_done_cycle = cycle;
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

  always @(posedge clk) begin
    if (rst_n && tier_evt.valid && tier_evt.kind == TIER_EVT_RETIRE) retire_events++;
  end

  // Moves a hot frame to the cold tier and frees its pages, or parks them
  // while a read still streams from them.
  task automatic swap_out(input kz_frame_idx_t idx, input bit park);
    frame_c f;
    f = frames[idx];
    f.state = TIER_COLD;
    update_entry(idx, entry_of(f));
    foreach (f.pages[k]) begin
      if (park) parked_pages.push_back(f.pages[k]);
      else free_pages.push_back(f.pages[k]);
    end
  endtask

  task automatic set_state(input kz_frame_idx_t idx, input kz_tier_state_e state);
    frames[idx].state = state;
    update_entry(idx, entry_of(frames[idx]));
  endtask

  task automatic make_room(input int unsigned pages, input kz_frame_idx_t keep);
    kz_frame_idx_t victims[$];
    while (free_pages.size() < pages) begin
      victims.delete();
      for (int i = 0; i < FRAMES; i++) begin
        if (frames[i] != null && is_hot_state(frames[i].state) && i != keep) victims.push_back(i);
      end
      if (victims.size() == 0) $fatal(1, "no frame left to move out");
      swap_out(victims[$urandom_range(0, victims.size()-1)], 1'b0);
    end
  endtask

  task automatic make_frame(input int unsigned stream, input int unsigned raw_len,
                            input int unsigned bad, output kz_frame_idx_t idx);
    frame_c      f;
    int unsigned pages;
    int unsigned pick;

    f           = new();
    f.stream    = stream;
    f.seq       = next_seq[stream];
    f.raw_len   = raw_len;
    f.bad       = bad;
    f.state     = TIER_HOT;
    f.mode      = MODE_RAW;
    f.fault_pos = raw_len;
    f.data      = new[raw_len];
    foreach (f.data[k]) f.data[k] = 8'($urandom);
    next_seq[stream] = (next_seq[stream] + 1) % (1 << SEQ_W);
    idx = idx_of(stream, f.seq);

    if (frames[idx] != null && is_hot_state(frames[idx].state)) swap_out(idx, 1'b0);
    pages = (HDR_BYTES + raw_len + PAGE_BYTES - 1) / PAGE_BYTES;
    make_room(pages, idx);
    repeat (pages) begin
      pick = $urandom_range(0, free_pages.size() - 1);
      f.pages.push_back(free_pages[pick]);
      free_pages.delete(pick);
    end

    write_frame_bytes(f);
    commit_entry(idx, entry_of(f));
    frames[idx] = f;
  endtask


  // ==========================================================================
  // CODED FRAMES
  // ==========================================================================
  // Frames of every mode are coded by the reference model. The expected bytes
  // and the first error byte of a broken payload come from the model's
  // decoders, read by the rule of Host reads: a fault found after the last
  // record's codes fails the last record.
  typedef enum int unsigned {
    CONTENT_TEXT,
    CONTENT_RUNS,
    CONTENT_PERIOD,
    CONTENT_RANDOM,
    CONTENT_TOKENS,  // LZSS tokens drawn at random, overlapping copies and far distances
    CONTENT_LONE,    // LZSS groups of odd literals, the last group a single literal
    CONTENT_SENSOR,
    CONTENT_WRAP,    // timestamps that cross 2^32
    CONTENT_WILD,    // random timestamps and values, the longest codes
    CONTENT_ECHO     // random records repeated every 16, long codes that LZSS copies
  } content_e;

  typedef enum int unsigned {
    BREAK_NONE,
    BREAK_SHORT,     // payload cut short
    BREAK_DISTANCE,  // a match reaching before the frame start
    BREAK_PAD        // nonzero padding
  } break_e;

  kz_model_pkg::kz_ts_state ts_states    [STREAMS];
  int unsigned              coded_frames [      4];
  int unsigned              broken_frames[      4];

  function automatic int unsigned window_bytes(input int unsigned window);
    return 128 << window;
  endfunction

  function automatic kz_model_pkg::kz_ts_state stream_state(input int unsigned stream);
    if (ts_states[stream] == null) ts_states[stream] = new();
    return ts_states[stream];
  endfunction

  function automatic void add_bytes(input kz_model_pkg::kz_frame frame, input int unsigned stream,
                                    input byte unsigned bytes[$]);
    kz_model_pkg::kz_record record;
    record = kz_model_pkg::kz_record::make(stream, bytes);
    frame.add_record(record);
  endfunction

  // Records of a byte mode up to about raw_target bytes
  function automatic void byte_records(input kz_model_pkg::kz_frame frame,
                                       input int unsigned stream, input content_e content,
                                       input int unsigned raw_target);
    kz_model_pkg::kz_text_gen text;
    kz_model_pkg::kz_record   record;
    byte unsigned             bytes  [$];
    byte unsigned             pattern[$];
    int unsigned              length;
    int unsigned              period;

    text   = new($urandom, stream, $urandom);
    period = $urandom_range(2, 40);
    for (int k = 0; k < period; k++) pattern.push_back(8'($urandom));
    while (frame.raw_length() < raw_target) begin
      bytes.delete();
      case (content)
        CONTENT_TEXT: begin
          record = text.next();
          bytes  = record.data;
        end
        CONTENT_RUNS: begin
          length = $urandom_range(4, 256);
          repeat (length) bytes.push_back(($urandom_range(0, 3) == 0) ? 8'($urandom) : 8'h20);
          for (int k = 1; k < bytes.size(); k++)
          if ($urandom_range(0, 9) != 0) bytes[k] = bytes[k-1];
        end
        CONTENT_PERIOD: begin
          length = $urandom_range(4, 256);
          for (int k = 0; k < length; k++) begin
            bytes.push_back(pattern[(frame.raw_length()+k)%period]);
          end
        end
        default: begin
          length = $urandom_range(4, 256);
          repeat (length) bytes.push_back(8'($urandom));
        end
      endcase
      if (frame.raw_length() + bytes.size() > FRAME_BYTES_MAX) break;
      add_bytes(frame, stream, bytes);
    end
    if (frame.raw_length() < RECORD_MIN) begin
      bytes = '{8'h01, 8'h02, 8'h03, 8'h04};
      add_bytes(frame, stream, bytes);
    end
  endfunction

  function automatic void ts_records(input kz_model_pkg::kz_frame frame, input int unsigned stream,
                                     input content_e content, input int unsigned count);
    kz_model_pkg::kz_sensor_gen sensor;
    kz_model_pkg::kz_record     record;
    int unsigned                period;
    int unsigned                start;
    kz_model_pkg::kz_record     echo   [$];

    period = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 20) : $urandom_range(1, 1_000_000);
    start  = $urandom;
    if (content == CONTENT_WRAP) start = 32'hFFFF_FFFF - period * ($urandom_range(0, count - 1));
    sensor = new($urandom, stream, period, start, $urandom_range(0, 200), $urandom_range(1, 300));
    if (content == CONTENT_ECHO) begin
      repeat (16) echo.push_back(kz_model_pkg::kz_record::make_ts(stream, $urandom, $urandom));
    end
    for (int n = 0; n < count; n++) begin
      if (content == CONTENT_ECHO) begin
        record = echo[n%16];
      end else if (content == CONTENT_WILD && $urandom_range(0, 3) != 0) begin
        record = kz_model_pkg::kz_record::make_ts(stream, $urandom, $urandom);
      end else begin
        record = sensor.next();
      end
      frame.add_record(record);
    end
  endfunction

  // LZSS tokens drawn at random up to raw_target output bytes. A broken frame
  // gets one match that reaches before the frame start.
  function automatic void token_payload(input int unsigned window, input int unsigned raw_target,
                                        input bit broken, output byte unsigned payload[$]);
    byte unsigned group[$];
    logic [7:0] flags;
    logic [15:0] code;
    int unsigned tokens;
    int unsigned pos;
    int unsigned length;
    int unsigned distance;
    int unsigned reach;
    int unsigned break_at;
    int unsigned pick;

    payload.delete();
    flags    = '0;
    tokens   = 0;
    pos      = 0;
    break_at = broken ? $urandom_range(0, 40) : FRAME_BYTES_MAX;
    while (pos < raw_target) begin
      reach = (pos < window) ? pos : window;
      pick  = $urandom_range(0, 99);
      if (pos >= break_at && pos < window) begin
        length   = 3;
        distance = $urandom_range(pos + 1, window);
        break_at = FRAME_BYTES_MAX;
      end else if (reach == 0 || raw_target - pos < 3 || pick < 35) begin
        length = 0;
      end else begin
        length = $urandom_range(3, (raw_target - pos > 34) ? 34 : raw_target - pos);
        if (pick < 50) distance = 1;
        else if (pick < 70) distance = $urandom_range(1, (reach > 8) ? 8 : reach);
        else if (pick < 80) distance = reach;
        else distance = $urandom_range(1, reach);
      end
      if (length == 0) begin
        group.push_back(($urandom_range(0, 1) == 0) ? 8'($urandom_range(65, 70)) : 8'($urandom));
        pos++;
      end else begin
        code = {2'b00, 5'(length - 3), 9'(distance - 1)};
        flags[tokens] = 1'b1;
        group.push_back(code[7:0]);
        group.push_back(code[15:8]);
        pos += length;
      end
      tokens++;
      if (tokens == 8 || pos >= raw_target) begin
        payload.push_back(flags);
        foreach (group[k]) payload.push_back(group[k]);
        group.delete();
        flags  = '0;
        tokens = 0;
      end
    end
  endfunction

  // Groups of eight odd literals and a last group of one literal. A raw
  // length of 64k + 1 codes to 72k + 2 payload bytes, which puts the last flag
  // byte first in the frame's last word. The byte four words back, which the
  // decoder's buffer still holds in that word's slot, has bit 0 set.
  function automatic void lone_payload(input int unsigned raw_target,
                                       output byte unsigned payload[$]);
    payload.delete();
    for (int unsigned pos = 0; pos < raw_target; pos++) begin
      if (pos % 8 == 0) payload.push_back(8'h00);
      payload.push_back(8'($urandom) | 8'h01);
    end
  endfunction

  // A literal of an LZSS payload at random within the first window becomes a
  // match whose distance reaches before the frame start.
  function automatic void break_distance(input int unsigned window, ref byte unsigned payload[$]);
    int unsigned index;
    int unsigned pos;
    int unsigned flag_at;
    int unsigned literal_at[$];
    int unsigned literal_pos[$];
    int unsigned literal_flag[$];
    int unsigned literal_slot[$];
    int unsigned pick;
    logic [7:0] flags;
    logic [15:0] code;

    index = 0;
    pos   = 0;
    while (index < payload.size() && pos < window) begin
      flag_at = index;
      flags   = payload[index];
      index++;
      for (int t = 0; t < 8 && index < payload.size(); t++) begin
        if (flags[t]) begin
          if (index + 1 >= payload.size()) break;
          code = {payload[index+1], payload[index]};
          pos += 32'(code[13:9]) + 3;
          index += 2;
        end else begin
          if (pos < window) begin
            literal_at.push_back(index);
            literal_pos.push_back(pos);
            literal_flag.push_back(flag_at);
            literal_slot.push_back(t);
          end
          pos++;
          index++;
        end
      end
    end
    if (literal_at.size() == 0) return;
    pick = $urandom_range(0, literal_at.size() - 1);
    code = {2'b00, 5'd0, 9'($urandom_range(literal_pos[pick] + 1, window) - 1)};
    payload[literal_flag[pick]][literal_slot[pick]] = 1'b1;
    payload[literal_at[pick]] = code[7:0];
    payload.insert(literal_at[pick] + 1, code[15:8]);
  endfunction

  // Expected bytes and first error byte from the model's decoders
  function automatic void expect_decode(input frame_c f, input kz_model_pkg::kz_frame frame);
    kz_model_pkg::kz_bytes_t decoded;
    kz_model_pkg::kz_bytes_t coded;
    kz_model_pkg::kz_record  records  [$];
    string                   error;
    string                   ts_error;
    int unsigned             count;

    count    = frame.raw_len / 8;
    error    = "";
    ts_error = "";
    decoded.delete();
    case (frame.mode)
      kz_model_pkg::MODEL_LZSS: begin
        error = kz_model_pkg::kz_lzss::decode(frame.payload, window_bytes(frame.window),
                                              frame.raw_len, decoded);
        f.fault_pos = (error != "" || decoded.size() < frame.raw_len) ? decoded.size() : frame.raw_len;
      end
      default: begin
        if (frame.mode == kz_model_pkg::MODEL_TS) begin
          coded = frame.payload;
        end else begin
          error = kz_model_pkg::kz_lzss::decode(frame.payload, window_bytes(frame.window),
                                                (count * 70 + 7) / 8, coded);
        end
        ts_error = kz_model_pkg::kz_ts_codec::decode(coded, count, frame.first_ts,
                                                     frame.start_delta, frame.stream, records);
        foreach (records[r]) foreach (records[r].data[k]) decoded.push_back(records[r].data[k]);
        if (records.size() < count) f.fault_pos = 8 * records.size();
        else if (error != "" || ts_error != "") f.fault_pos = 8 * (count - 1);
        else f.fault_pos = frame.raw_len;
        if (error == "") error = ts_error;
      end
    endcase
    f.fault = error;
    f.data  = new[frame.raw_len];
    foreach (f.data[k]) f.data[k] = (k < decoded.size()) ? decoded[k] : 8'h00;
  endfunction

  task automatic make_coded_frame(input int unsigned stream, input int unsigned mode,
                                  input int unsigned window, input content_e content,
                                  input break_e broken, input int unsigned size,
                                  output kz_frame_idx_t idx, input int unsigned bad = 0);
    kz_model_pkg::kz_frame    frame;
    kz_model_pkg::kz_ts_state state;
    kz_model_pkg::kz_ts_state opened;
    kz_model_pkg::kz_uints_t  ends;
    kz_model_pkg::kz_bytes_t  coded;
    kz_model_pkg::kz_bytes_t  image;
    kz_model_pkg::kz_bytes_t  decoded;
    frame_c                   f;
    int unsigned              pages;
    int unsigned              pick;
    int unsigned              ts_bits;
    int unsigned              value_bits;
    int unsigned              pad;
    string                    error;

    f                = new();
    f.stream         = stream;
    f.seq            = next_seq[stream];
    f.state          = TIER_HOT;
    f.mode           = mode;
    f.bad            = 0;
    next_seq[stream] = (next_seq[stream] + 1) % (1 << SEQ_W);
    idx              = idx_of(stream, f.seq);

    frame            = new(stream, kz_model_pkg::kz_model_mode_e'(mode), 2'(window), 14'(f.seq));
    state            = stream_state(stream);
    opened           = state.copy();
    if (mode == MODE_TS || mode == MODE_TS_LZSS) begin
      ts_records(frame, stream, content, size / 8);
      void'(frame.encode(state));
      pad = (8 - (frame.ts_bits + frame.value_bits) % 8) % 8;
      if (broken == BREAK_PAD && pad != 0) begin
        coded = kz_model_pkg::kz_ts_codec::encode(frame.records, opened, ends, ts_bits, value_bits);
        coded[coded.size()-1] |= 8'h01;
        if (mode == MODE_TS) frame.payload = coded;
        else frame.payload = kz_model_pkg::kz_lzss::encode(coded, ends, window_bytes(window));
      end
    end else if (content == CONTENT_TOKENS || content == CONTENT_LONE) begin
      if (content == CONTENT_LONE) lone_payload(size, frame.payload);
      else token_payload(window_bytes(window), size, broken == BREAK_DISTANCE, frame.payload);
      error = kz_model_pkg::kz_lzss::decode(frame.payload, window_bytes(window), FRAME_BYTES_MAX,
                                            decoded);
      frame.raw_len = size;
      if (decoded.size() >= 4) frame.first_ts = {decoded[3], decoded[2], decoded[1], decoded[0]};
    end else begin
      byte_records(frame, stream, content, size);
      void'(frame.encode(state));
    end

    if (broken == BREAK_DISTANCE && content != CONTENT_TOKENS) begin
      break_distance(window_bytes(window), frame.payload);
    end
    if (broken == BREAK_SHORT && frame.payload.size() > 1) begin
      pick = $urandom_range(1, (frame.payload.size() > 9) ? 8 : frame.payload.size() - 1);
      repeat (pick) void'(frame.payload.pop_back());
    end
    frame.payload_len = frame.payload.size();
    frame.crc         = kz_model_pkg::kz_crc::zlib(frame.payload);
    image             = {frame.header_bytes(), frame.payload};

    f.raw_len         = frame.raw_len;
    f.payload_len     = frame.payload_len;
    expect_decode(f, frame);
    if (broken == BREAK_NONE && content != CONTENT_TOKENS && content != CONTENT_LONE) begin
      checks++;
      if (f.fault_pos != f.raw_len) fail($sformatf("model round trip failed: %s", f.fault));
      foreach (f.data[k]) if (f.data[k] != frame.data[k]) fail("model round trip differs");
    end
    // Headers that disagree with the entry: a payload length of another page
    // count, or a time-series raw length that is not a multiple of 8.
    f.bad = bad;
    if (bad == BAD_PAGES) begin
      image[16] = 8'(frame.payload_len + PAGE_BYTES);
      image[17] = 8'((frame.payload_len + PAGE_BYTES) >> 8);
    end else if (bad == BAD_TS_LENGTH) begin
      f.raw_len = frame.raw_len - 4;
      image[6]  = 8'(f.raw_len);
      image[7]  = 8'(f.raw_len >> 8);
    end
    if (broken != BREAK_NONE && f.fault_pos < f.raw_len) broken_frames[mode]++;
    if (broken != BREAK_NONE) begin
      $display(
          "tb: frame of mode %0d broken by kind %0d: raw %0d, payload %0d, first error byte %0d (%s)",
          mode, broken, frame.raw_len, frame.payload.size(), f.fault_pos, f.fault);
    end
    coded_frames[mode]++;

    if (frames[idx] != null && is_hot_state(frames[idx].state)) swap_out(idx, 1'b0);
    pages = (image.size() + PAGE_BYTES - 1) / PAGE_BYTES;
    make_room(pages, idx);
    repeat (pages) begin
      pick = $urandom_range(0, free_pages.size() - 1);
      f.pages.push_back(free_pages[pick]);
      free_pages.delete(pick);
    end
    begin
      byte unsigned bytes[];
      bytes = new[image.size()];
      foreach (image[k]) bytes[k] = image[k];
      write_image(f, bytes);
    end
    commit_entry(idx, entry_of(f));
    frames[idx] = f;
  endtask

  // A coded frame of a random mode, window, content and fault
  task automatic make_random_coded(input int unsigned stream, output kz_frame_idx_t idx);
    int unsigned mode;
    int unsigned window;
    int unsigned size;
    int unsigned pick;
    content_e    content;
    break_e      broken;

    mode   = $urandom_range(1, 3);
    window = $urandom_range(0, 2);
    pick   = $urandom_range(0, 99);
    if (pick < 15) size = FRAME_BYTES_MAX;
    else if (pick < 30) size = $urandom_range(8, 64);
    else size = $urandom_range(8, 3000);
    if (mode == MODE_LZSS) begin
      pick = $urandom_range(0, 99);
      if (pick < 30) content = CONTENT_TEXT;
      else if (pick < 45) content = CONTENT_RUNS;
      else if (pick < 60) content = CONTENT_PERIOD;
      else if (pick < 70) content = CONTENT_RANDOM;
      else content = CONTENT_TOKENS;
    end else begin
      pick = $urandom_range(0, 99);
      if (pick < 60) content = CONTENT_SENSOR;
      else if (pick < 80) content = CONTENT_WRAP;
      else content = CONTENT_WILD;
    end
    pick = $urandom_range(0, 99);
    if (pick < 80) broken = BREAK_NONE;
    else if (pick < 87) broken = BREAK_SHORT;
    else if (pick < 94 && mode != MODE_TS) broken = BREAK_DISTANCE;
    else if (mode != MODE_LZSS) broken = BREAK_PAD;
    else broken = BREAK_SHORT;
    make_coded_frame(stream, mode, window, content, broken, size, idx);
  endtask

  // ==========================================================================
  // AXI MASTER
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
  } beat_t;

  typedef struct {
    logic [S_ID_W-1:0] id;
    logic [7:0]        len;
  } write_t;

  burst_t                       ar_pending            [$];
  beat_t                        r_expect              [$];
  write_t                       aw_pending            [$];
  write_t                       w_pending             [$];
  logic            [S_ID_W-1:0] b_expect              [$];
  int unsigned                  ar_gap_percent;
  int unsigned                  r_stall_percent;
  int unsigned                  w_gap_percent;
  int unsigned                  b_stall_percent;
  int unsigned                  check_percent;
  int unsigned                  bursts_sent;
  int unsigned                  beats_seen;
  int unsigned                  error_bursts_expected;
  int unsigned                  error_bursts_counted;
  int unsigned                  error_irqs_counted;
  int unsigned                  w_bursts_done;
  int unsigned                  b_seen;
  int unsigned                  restarts;
  int unsigned                  seeks;
  int unsigned                  rewinds;
  int unsigned                  faults_seen;
  int unsigned                  overlaps;
  int unsigned                  flag_tokens;
  int unsigned                  ts_records_seen;
  int unsigned                  coded_skips;
  int unsigned                  resumes;
  int unsigned                  header_faults;
  int unsigned                  stale_reads;
  int unsigned                  cold_resumes;
  int unsigned                  cold_seeks;
  int unsigned                  cold_rewinds;
  int unsigned                  cold_header_faults;
  int unsigned                  r_stalls;
  longint unsigned              measure_start;
  longint unsigned              last_r_cycle;
  bit                           measure_armed;

  // Expected beats from the frame model, by the rules of the specification
  function automatic void expect_burst(input burst_t b);
    frame_c      f;
    int unsigned stream;
    int unsigned seq;
    int unsigned offset;
    int unsigned bytes;
    int unsigned aligned;
    int unsigned start;
    int unsigned stop;
    bit          served;
    bit          refused;
    bit          any_error;
    bit          ok;
    beat_t       beat;

    stream    = b.addr[31:26];
    seq       = b.addr[25:12];
    offset    = b.addr[11:0];
    f         = frames[idx_of(stream, seq)];
    served    = (f != null) && (f.seq == seq) && is_served(f) && (f.bad == 0);
    refused   = (b.burst != AXI_BURST_INCR) || (b.size > 2);
    bytes     = 1 << b.size;
    aligned   = offset - (offset % bytes);
    any_error = 0;

    for (int i = 0; i <= b.len; i++) begin
      beat.id   = b.id;
      beat.last = (i == b.len);
      beat.data = '0;
      ok        = served && !refused;
      if (ok) begin
        start = (i == 0) ? offset : aligned + i * bytes;
        stop  = start - (start % bytes) + bytes;
        for (int o = start; o < stop; o++) begin
          if (o >= f.raw_len || o >= f.fault_pos) ok = 0;
        end
        if (ok) begin
          for (int o = start; o < stop; o++) beat.data[8*(o%4)+:8] = f.data[o];
        end else begin
          beat.data = '0;
        end
      end
      beat.resp = ok ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
      any_error |= !ok;
      r_expect.push_back(beat);
    end
    if (any_error) error_bursts_expected++;
  endfunction

  // AR channel
  burst_t ar_current;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arvalid <= 1'b0;
      arid    <= '0;
      araddr  <= '0;
      arlen   <= '0;
      arsize  <= '0;
      arburst <= '0;
    end else begin
      if (arvalid && arready) begin
        expect_burst(ar_current);
        bursts_sent++;
        arvalid <= 1'b0;
      end
      if ((!arvalid || arready) && ar_pending.size() > 0 && $urandom_range(
              0, 99
          ) >= ar_gap_percent) begin
        ar_current = ar_pending.pop_front();
        arvalid <= 1'b1;
        arid    <= ar_current.id;
        araddr  <= ar_current.addr;
        arlen   <= ar_current.len;
        arsize  <= ar_current.size;
        arburst <= ar_current.burst;
        if (measure_armed) begin
          measure_start = cycle;
          measure_armed = 0;
        end
      end
    end
  end

  // R channel
  always @(posedge clk or negedge rst_n) begin
    beat_t expected;
    if (!rst_n) begin
      rready <= 1'b0;
    end else begin
      if (rvalid && rready) begin
        beats_seen++;
        last_r_cycle = cycle;
        if (r_expect.size() == 0) begin
          fail("R beat without a burst");
        end else begin
          expected = r_expect.pop_front();
          checks++;
          if (rid !== expected.id || rresp !== expected.resp || rlast !== expected.last
              || rdata !== expected.data) begin
            fail($sformatf(
                 "R beat id %0h resp %0d last %0d data %08h, expected id %0h resp %0d last %0d data %08h",
                 rid,
                 rresp,
                 rlast,
                 rdata,
                 expected.id,
                 expected.resp,
                 expected.last,
                 expected.data
                 ));
          end
        end
      end
      rready <= $urandom_range(0, 99) >= r_stall_percent;
    end
  end

  // AW, W and B channels. W beats are offered before their AW is taken.
  write_t aw_current;
  int unsigned w_beat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awvalid <= 1'b0;
      awid    <= '0;
      awaddr  <= '0;
      awlen   <= '0;
      awsize  <= '0;
      awburst <= '0;
    end else begin
      if (awvalid && awready) begin
        b_expect.push_back(aw_current.id);
        awvalid <= 1'b0;
      end
      if ((!awvalid || awready) && aw_pending.size() > 0 && $urandom_range(
              0, 99
          ) >= w_gap_percent) begin
        aw_current = aw_pending.pop_front();
        w_pending.push_back(aw_current);
        awvalid <= 1'b1;
        awid    <= aw_current.id;
        awaddr  <= $urandom;
        awlen   <= aw_current.len;
        awsize  <= 3'($urandom_range(0, 2));
        awburst <= 2'($urandom_range(0, 2));
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wvalid <= 1'b0;
      wdata  <= '0;
      wstrb  <= '0;
      wlast  <= 1'b0;
      w_beat = 0;
    end else begin
      if (wvalid && wready) begin
        if (wlast) begin
          void'(w_pending.pop_front());
          w_bursts_done++;
          w_beat = 0;
        end else begin
          w_beat++;
        end
        wvalid <= 1'b0;
      end
      if ((!wvalid || wready) && w_pending.size() > 0 && $urandom_range(
              0, 99
          ) >= w_gap_percent) begin
        wvalid <= 1'b1;
        wdata  <= $urandom;
        wstrb  <= 4'($urandom);
        wlast  <= w_beat == w_pending[0].len;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bready <= 1'b0;
    end else begin
      if (bvalid && bready) begin
        b_seen++;
        checks++;
        if (b_expect.size() == 0) begin
          fail("B without a write");
        end else if (bid !== b_expect.pop_front() || bresp !== AXI_RESP_SLVERR) begin
          fail($sformatf("B id %0h resp %0d", bid, bresp));
        end
        if (b_seen > w_bursts_done) fail("B before the last W beat");
      end
      bready <= $urandom_range(0, 99) >= b_stall_percent;
    end
  end

  // ==========================================================================
  // STAGING MODEL
  // ==========================================================================
  // Stands in for the cold fetch unit. A request is answered after a random
  // delay, with an error for a frame whose fetch fails, else with a buffer
  // that now holds the frame's cold copy. Buffers that are not held are
  // overwritten at random, as a prefetch would, so a read of a buffer the
  // decompressor does not hold shows in the data.
  localparam int unsigned STAGE_WORDS = 1 << STAGE_WORD_W;
  localparam int unsigned STAGE_GUARD = 3;  // cycles from an answer until the hold must show

  logic [WORD_W-1:0] stage_mem[STAGE_BUFS][STAGE_WORDS];
  int unsigned stage_delay_max;
  int unsigned stage_stall_percent;
  int unsigned stage_scribble_percent;
  int unsigned stage_error_percent;  // of frames with a bad header, answered as an error
  int unsigned stage_requests;
  int unsigned stage_errors;
  int unsigned stage_reads;
  int unsigned stage_scribbles;
  int unsigned stage_held_waits;  // cycles a held buffer waited for a later burst
  int unsigned stage_guard[STAGE_BUFS];
  bit stage_busy;
  int unsigned stage_countdown;
  kz_stage_req_t stage_current;
  logic [WORD_W-1:0] stage_word;
  logic [WORD_W-1:0] stage_rdata_late;

  initial begin
    for (int b = 0; b < STAGE_BUFS; b++) begin
      for (int w = 0; w < STAGE_WORDS; w++) stage_mem[b][w] = {$urandom, $urandom};
    end
  end

  function automatic void stage_fill(input int unsigned buffer, input frame_c f);
    logic [WORD_W-1:0] word;
    for (int w = 0; w < STAGE_WORDS; w++) begin
      word = {$urandom, $urandom};
      for (int b = 0; b < WORD_BYTES; b++) begin
        if (WORD_BYTES * w + b < f.image.size()) word[8*b+:8] = f.image[WORD_BYTES*w+b];
      end
      stage_mem[buffer][w] = word;
    end
  endfunction

  // The answer for a request, checked against the frame model
  task automatic stage_answer(input kz_stage_req_t request, output bit error,
                              output int unsigned buffer);
    frame_c f;
    f = frames[request.idx];
    error = 1'b1;
    buffer = $urandom_range(0, STAGE_BUFS - 1);
    checks++;
    if (f == null || f.state != TIER_COLD || request.seq != SEQ_W'(f.seq)) begin
      fail($sformatf(
           "stage request for frame %0h sequence %0d that is not COLD", request.idx, request.seq));
    end else if (request.entry !== entry_of(f)) begin
      fail($sformatf("stage request for frame %0h with an entry that differs", request.idx));
    end else if (stage_hold != '0) begin
      fail("stage request while a buffer is held");
    end else if (f.cold_bad) begin
      error = 1'b1;
    end else if (f.bad != 0 && $urandom_range(0, 99) < stage_error_percent) begin
      error = 1'b1;
    end else begin
      error = 1'b0;
      stage_fill(buffer, f);
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    bit          error;
    int unsigned buffer;
    if (!rst_n) begin
      stage_req_ready <= 1'b0;
      stage_rsp_valid <= 1'b0;
      stage_rsp_error <= 1'b0;
      stage_rsp_buf   <= 1'b0;
      stage_busy = 0;
      foreach (stage_guard[b]) stage_guard[b] = 0;
    end else begin
      stage_rsp_valid <= 1'b0;

      // the word of a read, the read latency later, else anything
      stage_word = {$urandom, $urandom};
      if (stage_rd_valid) begin
        stage_reads++;
        stage_word = stage_mem[stage_rd.buf_sel][stage_rd.word];
        if (!stage_hold[stage_rd.buf_sel]) begin
          fail($sformatf("staging buffer %0d read while not held", stage_rd.buf_sel));
        end
      end
      if (kz_decomp_pkg::STAGE_RD_LATENCY == 1) begin
        stage_rdata <= stage_word;
      end else begin
        stage_rdata_late <= stage_word;
        stage_rdata      <= stage_rdata_late;
      end
      checks++;
      if (stage_hold == 2'b11) fail("both staging buffers held");
      if (stage_hold != '0 && !u_decomp.job_valid_q && !stage_busy) stage_held_waits++;

      if (stage_busy) begin
        if (stage_countdown == 0) begin
          stage_answer(stage_current, error, buffer);
          stage_busy = 0;
          stage_rsp_valid <= 1'b1;
          stage_rsp_error <= error;
          stage_rsp_buf   <= 1'(buffer);
          if (error) stage_errors++;
          else stage_guard[buffer] = STAGE_GUARD;
        end else begin
          stage_countdown--;
        end
      end
      if (stage_req_valid && stage_req_ready) begin
        stage_requests++;
        if (stage_busy) fail("stage request before the last one was answered");
        stage_busy      = 1;
        stage_current   = stage_req;
        stage_countdown = $urandom_range(0, stage_delay_max);
      end
      stage_req_ready <= $urandom_range(0, 99) >= stage_stall_percent;

      // prefetch traffic into buffers nobody holds
      for (int b = 0; b < STAGE_BUFS; b++) begin
        if (stage_guard[b] > 0) begin
          stage_guard[b]--;
        end else if (!stage_hold[b] && $urandom_range(0, 99) < stage_scribble_percent) begin
          stage_scribbles++;
          stage_mem[b][$urandom_range(0, STAGE_WORDS-1)] = {$urandom, $urandom};
        end
      end
    end
  end

  // ==========================================================================
  // CONTENTION ON THE TABLE PORT
  // ==========================================================================
  kz_tier_entry_t check_expect;
  bit             check_pending;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid <= 1'b0;
      check_idx   <= '0;
      check_pending = 0;
    end else begin
      if (check_rsp_valid) begin
        checks++;
        if (!check_pending) fail("check response without a grant");
        else if (check_rsp !== check_expect) fail("check response differs from the table model");
        check_pending = 0;
      end
      if (check_valid && check_ready) begin
        check_expect  = frames[check_idx] == null ? '0 : entry_of(frames[check_idx]);
        check_pending = 1;
        check_valid <= 1'b0;
      end
      if ((!check_valid || check_ready) && $urandom_range(0, 99) < check_percent) begin
        check_valid <= 1'b1;
        check_idx   <= kz_frame_idx_t'($urandom);
      end
    end
  end

  // ==========================================================================
  // MONITORS
  // ==========================================================================
  bit          first_ar_pending;
  bit          first_aw_pending;
  logic        init_done_prev;
  int unsigned init_cycles;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_prev <= 1'b0;
      init_cycles = 0;
    end else begin
      init_done_prev <= tier_init_done;
      if (!tier_init_done) init_cycles++;
      if (!tier_init_done && (arready || awready || wready || lookup_ready || commit_ready)) begin
        fail("port ready during the init sweep");
      end
      if (arvalid && arready && first_ar_pending) begin
        checks++;
        first_ar_pending = 0;
        if (init_done_prev) fail("AR not taken in the first cycle after the init sweep");
      end
      if (awvalid && awready && first_aw_pending) begin
        checks++;
        first_aw_pending = 0;
        if (init_done_prev) fail("AW not taken in the first cycle after the init sweep");
      end
      if (read_count.read_error) error_bursts_counted++;
      if (read_irq.read_error) error_irqs_counted++;
      if (u_decomp.job_restart) restarts++;
      if (u_decomp.job_seek) seeks++;
      if (u_decomp.job_rewind) rewinds++;
      if (u_decomp.fault_seen) faults_seen++;
      if (u_decomp.u_lzss.parse_token && u_decomp.u_lzss.is_match
          && 32'(u_decomp.u_lzss.distance) < 32'(u_decomp.u_lzss.length)) begin
        overlaps++;
      end
      if (u_decomp.u_lzss.parse_token && u_decomp.u_lzss.slot_q == 4'd8) flag_tokens++;
      if (u_decomp.u_ts.sum_go) ts_records_seen++;
      if (u_decomp.job_start && u_decomp.tag_match && !u_decomp.tag_raw && !u_decomp.job_rewind
          && u_decomp.pend_q.offset != u_decomp.tag_next_q) begin
        coded_skips++;
      end
      if (u_decomp.job_start && !u_decomp.job_restart && !u_decomp.job_seek && !u_decomp.job_rewind)
        resumes++;
      if (u_decomp.job_start && !u_decomp.job_restart && u_decomp.tag_cold_q) cold_resumes++;
      if (u_decomp.job_seek && u_decomp.tag_cold_q) cold_seeks++;
      if (u_decomp.job_rewind && u_decomp.tag_cold_q) cold_rewinds++;
      if (u_decomp.hdr_done && !u_decomp.hdr_ok && u_decomp.tag_cold_q) cold_header_faults++;
      if (u_decomp.hdr_done && !u_decomp.hdr_ok) header_faults++;
      if (u_decomp.flush && u_decomp.u_fetch.rd_valid_q && !u_decomp.hot_rd_ready_i) stale_reads++;
      if (rvalid && !rready) r_stalls++;
    end
  end

  // Idle and port closing, checked after the edge has settled
  int unsigned ar_queue_full;

  always @(posedge clk) begin
    #1;
    if (rst_n) begin
      if (read_idle && (r_expect.size() > 0 || b_expect.size() > 0)) begin
        fail("read port idle with a burst open");
      end
      if (port_block && (arready || awready || wready)) fail("port ready while blocked");
      if (decomp_idle && (dec_valid || hot_rd_valid || stage_rd_valid || stage_req_valid)) begin
        fail("decompressor idle with a handshake open");
      end
      if (u_read_port.ar_count == 3'd4) ar_queue_full++;
    end
  end

  initial begin
    #1;
    forever begin
      @(posedge clk);
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // ==========================================================================
  // TEST STEPS
  // ==========================================================================
  task automatic wait_idle();
    int unsigned quiet;
    quiet = 0;
    while (quiet < 8) begin
      @(posedge clk);
      if (ar_pending.size() == 0 && !arvalid && r_expect.size() == 0 && aw_pending.size() == 0
          && w_pending.size() == 0 && !awvalid && b_expect.size() == 0 && !check_valid) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
    checks++;
    if (!read_idle) fail("read port not idle with no burst open");
    if (error_bursts_counted != error_bursts_expected) begin
      fail($sformatf(
           "%0d error bursts counted, %0d expected", error_bursts_counted, error_bursts_expected));
    end
    if (error_irqs_counted != error_bursts_expected) fail("read error interrupts differ");
  endtask

  function automatic void reset_scoreboard();
    ar_pending.delete();
    r_expect.delete();
    aw_pending.delete();
    w_pending.delete();
    b_expect.delete();
    error_bursts_expected = 0;
    error_bursts_counted  = 0;
    error_irqs_counted    = 0;
    w_bursts_done         = 0;
    b_seen                = 0;
  endfunction

  function automatic burst_t make_burst(input int unsigned stream, input int unsigned seq,
                                        input int unsigned offset, input int unsigned len,
                                        input int unsigned size, input int unsigned burst);
    burst_t b;
    b.id    = S_ID_W'($urandom);
    b.addr  = (stream << 26) | ((seq % (1 << SEQ_W)) << 12) | (offset % 4096);
    b.len   = 8'(len);
    b.size  = 3'(size);
    b.burst = 2'(burst);
    return b;
  endfunction

  // An INCR burst is cut so that it stays in its 4 KiB window.
  function automatic int unsigned fit_len(input int unsigned offset, input int unsigned len,
                                          input int unsigned size);
    int unsigned bytes;
    int unsigned aligned;
    bytes   = 1 << size;
    aligned = offset - (offset % bytes);
    if (aligned + (len + 1) * bytes > 4096) return (4096 - aligned) / bytes - 1;
    return len;
  endfunction

  function automatic int unsigned random_len();
    int unsigned pick;
    pick = $urandom_range(0, 99);
    if (pick < 60) return $urandom_range(0, 15);
    if (pick < 90) return $urandom_range(16, 63);
    return $urandom_range(64, 255);
  endfunction

  function automatic int unsigned random_size();
    int unsigned pick;
    pick = $urandom_range(0, 99);
    if (pick < 15) return 0;
    if (pick < 30) return 1;
    return 2;
  endfunction

  function automatic void queue_write();
    write_t w;
    w.id  = S_ID_W'($urandom);
    w.len = ($urandom_range(0, 3) == 0) ? 8'($urandom) : 8'($urandom_range(0, 7));
    aw_pending.push_back(w);
  endfunction

  function automatic kz_frame_idx_t random_frame();
    kz_frame_idx_t live[$];
    for (int i = 0; i < FRAMES; i++) if (frames[i] != null) live.push_back(i);
    return live[$urandom_range(0, live.size()-1)];
  endfunction

  function automatic void queue_random_burst();
    frame_c      f;
    int unsigned pick;
    int unsigned offset;
    int unsigned size;
    int unsigned stream;
    int unsigned seq;

    pick = $urandom_range(0, 99);
    f    = frames[random_frame()];
    size = random_size();
    if (pick < 55) begin
      offset = $urandom_range(0, f.raw_len - 1);
      ar_pending.push_back(
          make_burst(
          f.stream, f.seq, offset, fit_len(offset, random_len(), size), size, AXI_BURST_INCR));
    end else if (pick < 65) begin
      // the beat straddling the end of the frame
      offset = (f.raw_len > 6) ? f.raw_len - $urandom_range(1, 6) : 0;
      ar_pending.push_back(
          make_burst(
          f.stream, f.seq, offset, fit_len(offset, $urandom_range(0, 3), size), size, AXI_BURST_INCR
          ));
    end else if (pick < 70) begin
      offset = $urandom_range(f.raw_len > 4095 ? 4095 : f.raw_len, 4095);
      ar_pending.push_back(
          make_burst(
          f.stream, f.seq, offset, fit_len(offset, random_len(), size), size, AXI_BURST_INCR));
    end else if (pick < 78) begin
      seq    = f.seq + (1 << SLOT_W) * $urandom_range(1, 3);
      offset = $urandom_range(0, 4095);
      ar_pending.push_back(
          make_burst(
          f.stream, seq, offset, fit_len(offset, random_len(), size), size, AXI_BURST_INCR));
    end else if (pick < 84) begin
      stream = $urandom_range(0, STREAMS - 1);
      seq    = $urandom_range(0, (1 << SEQ_W) - 1);
      offset = $urandom_range(0, 4095);
      ar_pending.push_back(
          make_burst(stream, seq, offset, fit_len(offset, random_len(), size), size, AXI_BURST_INCR
          ));
    end else if (pick < 88) begin
      ar_pending.push_back(
          make_burst(
          f.stream, f.seq, $urandom_range(0, 4095), $urandom_range(0, 15), size, AXI_BURST_FIXED));
    end else if (pick < 92) begin
      ar_pending.push_back(
          make_burst(f.stream, f.seq, 0, 4'($urandom_range(0, 3) * 4 + 3), size, AXI_BURST_WRAP));
    end else if (pick < 95) begin
      ar_pending.push_back(make_burst(
                           f.stream,
                           f.seq,
                           $urandom_range(
                               0, 4095
                           ),
                           random_len(),
                           $urandom_range(
                               3, 7
                           ),
                           AXI_BURST_INCR
                           ));
    end else begin
      // a sequential run with the same ID, partly with gaps
      offset = $urandom_range(0, f.raw_len - 1);
      for (int k = 0; k < 4; k++) begin
        int unsigned len;
        len = fit_len(offset, $urandom_range(0, 15), 2);
        ar_pending.push_back(make_burst(f.stream, f.seq, offset, len, 2, AXI_BURST_INCR));
        ar_pending[$].id = 4'hA;
        offset = offset - (offset % 4) + (len + 1) * 4 + (($urandom_range(0, 3) == 0) ? 8 : 0);
        if (offset >= 4096) break;
      end
    end
  endfunction

  task automatic build_frames(input int unsigned count);
    kz_frame_idx_t idx;
    int unsigned   pick;
    int unsigned   len;
    for (int n = 0; n < count; n++) begin
      pick = $urandom_range(0, 99);
      if (pick < 10) len = FRAME_BYTES_MAX;
      else if (pick < 20) len = $urandom_range(4, 40);
      else if (pick < 30) len = PAGE_BYTES * $urandom_range(1, 15) - HDR_BYTES;
      else len = $urandom_range(4, 2000);
      if ($urandom_range(0, 99) < 65) begin
        make_random_coded($urandom_range(0, 11), idx);
      end else begin
        make_frame($urandom_range(0, 11), len, ($urandom_range(0, 9) == 0) ? $urandom_range(
                   1, BAD_KINDS) : 0, idx);
      end
      pick = $urandom_range(0, 99);
      if (pick < 10) set_state(idx, TIER_MIGRATING);
      else if (pick < 15) set_state(idx, TIER_FAULTED);
      else if (pick < 20) begin
        swap_out(idx, 1'b0);
        frames[idx].cold_bad = $urandom_range(0, 4) == 0;
      end
    end
  endtask

  task automatic run_random(input int unsigned bursts, input int unsigned writes);
    r_stall_percent = $urandom_range(0, 60);
    ar_gap_percent = $urandom_range(0, 50);
    w_gap_percent = $urandom_range(0, 50);
    b_stall_percent = $urandom_range(0, 50);
    check_percent = $urandom_range(0, 30);
    u_hot.stall_percent = $urandom_range(0, 40);
    stage_delay_max = $urandom_range(0, 40);
    stage_stall_percent = $urandom_range(0, 60);
    stage_scribble_percent = $urandom_range(0, 50);
    stage_error_percent = $urandom_range(0, 100);
    for (int n = 0; n < bursts; n++) begin
      queue_random_burst();
      if (writes > 0 && $urandom_range(0, bursts - 1) < writes) queue_write();
      if (ar_pending.size() > 8) begin
        while (ar_pending.size() > 2) @(posedge clk);
      end
    end
    check_percent = 0;
    wait_idle();
  endtask

  task automatic directed_errors();
    kz_frame_idx_t idx;
    frame_c        f;
    int unsigned   stream;

    stream = 40;
    make_frame(stream, 1002, 0, idx);
    f = frames[idx];
    r_stall_percent = 20;

    // in range, then every refused kind
    ar_pending.push_back(make_burst(stream, f.seq, 0, 15, 2, AXI_BURST_INCR));
    ar_pending.push_back(make_burst(stream, f.seq + 16, 0, 3, 2, AXI_BURST_INCR));
    ar_pending.push_back(make_burst(stream, f.seq + 1, 0, 3, 2, AXI_BURST_INCR));
    ar_pending.push_back(make_burst(stream, f.seq, 1002, 3, 2, AXI_BURST_INCR));
    ar_pending.push_back(make_burst(stream, f.seq, 4000, 3, 0, AXI_BURST_INCR));
    ar_pending.push_back(make_burst(stream, f.seq, 990, 3, 2, AXI_BURST_INCR));
    ar_pending.push_back(make_burst(stream, f.seq, 996, 1, 2, AXI_BURST_INCR));
    ar_pending.push_back(make_burst(stream, f.seq, 1001, 1, 0, AXI_BURST_INCR));
    ar_pending.push_back(make_burst(stream, f.seq, 1000, 1, 1, AXI_BURST_INCR));
    ar_pending.push_back(make_burst(stream, f.seq, 1001, 0, 1, AXI_BURST_INCR));
    ar_pending.push_back(make_burst(stream, f.seq, 999, 0, 2, AXI_BURST_INCR));
    ar_pending.push_back(make_burst(stream, f.seq, 1001, 0, 2, AXI_BURST_INCR));
    ar_pending.push_back(make_burst(stream, f.seq, 0, 3, 2, AXI_BURST_FIXED));
    ar_pending.push_back(make_burst(stream, f.seq, 0, 3, 2, AXI_BURST_WRAP));
    ar_pending.push_back(make_burst(stream, f.seq, 0, 3, 3, AXI_BURST_INCR));
    ar_pending.push_back(make_burst(stream, f.seq, 0, 3, 2, 2'b11));
    ar_pending.push_back(make_burst(stream, f.seq, 3, 6, 2, AXI_BURST_INCR));
    ar_pending.push_back(make_burst(stream, f.seq, 5, 6, 1, AXI_BURST_INCR));
    ar_pending.push_back(make_burst(stream, f.seq, 7, 9, 0, AXI_BURST_INCR));
    wait_idle();

    // a frame of every header fault
    for (int bad = 1; bad <= BAD_KINDS; bad++) begin
      make_frame(stream, 300, bad, idx);
      ar_pending.push_back(make_burst(stream, frames[idx].seq, 10, 7, 2, AXI_BURST_INCR));
      ar_pending.push_back(make_burst(stream, frames[idx].seq, 296, 3, 2, AXI_BURST_INCR));
    end
    wait_idle();

    // cold, migrating and faulted entries
    make_frame(stream, 64, 0, idx);
    swap_out(idx, 1'b0);
    ar_pending.push_back(make_burst(stream, frames[idx].seq, 0, 3, 2, AXI_BURST_INCR));
    make_frame(stream, 64, 0, idx);
    set_state(idx, TIER_MIGRATING);
    ar_pending.push_back(make_burst(stream, frames[idx].seq, 0, 3, 2, AXI_BURST_INCR));
    make_frame(stream, 64, 0, idx);
    set_state(idx, TIER_FAULTED);
    ar_pending.push_back(make_burst(stream, frames[idx].seq, 0, 3, 2, AXI_BURST_INCR));
    wait_idle();

    // writes
    for (int n = 0; n < 6; n++) queue_write();
    wait_idle();
  endtask

  // Sequential bursts over the frames, one frame after another, and the
  // bytes per cycle from the first beat to the last
  task automatic read_in_order(input kz_frame_idx_t picked[$], input int unsigned beats,
                               output int unsigned total, output real rate);
    frame_c      f;
    int unsigned stop;

    total = 0;
    measure_armed = 1;
    foreach (picked[n]) begin
      f = frames[picked[n]];
      stop = f.raw_len - f.raw_len % 4;
      total += stop;
      for (int offset = 0; offset < stop; offset += 4 * beats) begin
        ar_pending.push_back(make_burst(
                             f.stream,
                             f.seq,
                             offset,
                             ((stop - offset) / 4 < beats) ? (stop - offset) / 4 - 1 : beats - 1,
                             2,
                             AXI_BURST_INCR
                             ));
      end
    end
    wait_idle();
    rate = real'(total) / real'(last_r_cycle - measure_start);
  endtask

  task automatic measure(input int unsigned beats, input int unsigned hot_stall, input bit check);
    kz_frame_idx_t idx;
    int unsigned   total;
    int unsigned   restarts_before;
    real           rate;

    make_frame(50, FRAME_BYTES_MAX, 0, idx);
    wait_idle();
    r_stall_percent = 0;
    ar_gap_percent = 0;
    check_percent = 0;
    u_hot.stall_percent = hot_stall;
    repeat (4) @(posedge clk);

    restarts_before = restarts;
    read_in_order('{idx}, beats, total, rate);
    $display(
        "tb: sequential %0d-beat bursts over a %0d-byte frame, hot stalls %0d%%: %0.3f bytes per cycle (%0d cycles), %0d frame starts",
        beats, FRAME_BYTES_MAX, hot_stall, rate, last_r_cycle - measure_start,
        restarts - restarts_before);
    checks++;
    if (check && rate < THROUGHPUT_TARGET)
      fail($sformatf("read rate %0.3f below %0.2f", rate, THROUGHPUT_TARGET));
    if (restarts - restarts_before != 1) fail("a sequential read decoded its frame more than once");
  endtask

  task automatic clear_hot();
    for (int i = 0; i < FRAMES; i++) begin
      if (frames[i] != null && is_hot_state(frames[i].state)) swap_out(i, 1'b0);
    end
  endtask

  // COLD frames of every mode, read in sequential bursts, by page seeks and
  // rewinds, with header faults that only the decompressor sees, and with
  // fetches that fail once and then pass.
  task automatic cold_directed();
    kz_frame_idx_t idx;
    frame_c        f;
    int unsigned   requests_before;

    clear_hot();
    wait_idle();
    r_stall_percent        = 20;
    stage_delay_max        = 30;
    stage_stall_percent    = 30;
    stage_scribble_percent = 50;
    stage_error_percent    = 0;

    // RAW: sequential, forward and backward seeks, a resume after a pause
    make_frame(20, 3000, 0, idx);
    swap_out(idx, 1'b0);
    f = frames[idx];
    for (int offset = 0; offset < 512; offset += 64) begin
      ar_pending.push_back(make_burst(f.stream, f.seq, offset, 15, 2, AXI_BURST_INCR));
    end
    ar_pending.push_back(make_burst(f.stream, f.seq, 2100, 31, 2, AXI_BURST_INCR));
    ar_pending.push_back(make_burst(f.stream, f.seq, 300, 7, 0, AXI_BURST_INCR));
    ar_pending.push_back(make_burst(f.stream, f.seq, 2990, 3, 2, AXI_BURST_INCR));
    wait_idle();
    repeat (50) @(posedge clk);
    ar_pending.push_back(make_burst(f.stream, f.seq, 308, 15, 1, AXI_BURST_INCR));
    wait_idle();

    // coded frames: sequential, then a rewind and a forward skip
    for (int mode = MODE_LZSS; mode <= MODE_TS_LZSS; mode++) begin
      make_coded_frame(21, mode, $urandom_range(0, 2),
                       (mode == MODE_LZSS) ? CONTENT_TEXT : CONTENT_SENSOR, BREAK_NONE,
                       8 * $urandom_range(100, 500), idx);
      swap_out(idx, 1'b0);
      f = frames[idx];
      for (int offset = 0; offset + 64 <= f.raw_len; offset += 64) begin
        ar_pending.push_back(make_burst(f.stream, f.seq, offset, 15, 2, AXI_BURST_INCR));
      end
      ar_pending.push_back(make_burst(f.stream, f.seq, 40, 7, 2, AXI_BURST_INCR));
      ar_pending.push_back(make_burst(f.stream, f.seq, f.raw_len - 40, 3, 2, AXI_BURST_INCR));
      wait_idle();
    end

    // broken payloads decode to the same error bytes as from hot pages
    for (int mode = MODE_LZSS; mode <= MODE_TS_LZSS; mode++) begin
      make_coded_frame(22, mode, 2, (mode == MODE_LZSS) ? CONTENT_TEXT : CONTENT_SENSOR,
                       (mode == MODE_TS) ? BREAK_PAD : BREAK_DISTANCE, 8 * $urandom_range(100, 500),
                       idx);
      swap_out(idx, 1'b0);
      f = frames[idx];
      for (int offset = 0; offset + 64 <= f.raw_len; offset += 64) begin
        ar_pending.push_back(make_burst(f.stream, f.seq, offset, 15, 2, AXI_BURST_INCR));
      end
      wait_idle();
    end

    // header faults in staged headers, answered as good fetches
    for (int bad = 1; bad <= BAD_KINDS; bad++) begin
      make_frame(23, 300, bad, idx);
      swap_out(idx, 1'b0);
      ar_pending.push_back(make_burst(23, frames[idx].seq, 10, 7, 2, AXI_BURST_INCR));
      ar_pending.push_back(make_burst(23, frames[idx].seq, 42, 7, 2, AXI_BURST_INCR));
    end
    wait_idle();

    // a fetch that fails, then the next burst fetches again and passes
    make_frame(24, 700, 0, idx);
    swap_out(idx, 1'b0);
    f = frames[idx];
    f.cold_bad = 1;
    requests_before = stage_requests;
    ar_pending.push_back(make_burst(f.stream, f.seq, 0, 15, 2, AXI_BURST_INCR));
    ar_pending.push_back(make_burst(f.stream, f.seq, 64, 15, 2, AXI_BURST_INCR));
    wait_idle();
    f.cold_bad = 0;
    ar_pending.push_back(make_burst(f.stream, f.seq, 128, 15, 2, AXI_BURST_INCR));
    ar_pending.push_back(make_burst(f.stream, f.seq, 192, 15, 2, AXI_BURST_INCR));
    wait_idle();
    checks++;
    if (stage_requests - requests_before != 3) begin
      fail($sformatf(
           "%0d stage requests for two failed bursts and a sequential pair",
           stage_requests - requests_before
           ));
    end

    // a hot frame read between two bursts of a staged one releases the buffer
    make_frame(25, 900, 0, idx);
    swap_out(idx, 1'b0);
    f = frames[idx];
    make_frame(26, 200, 0, idx);
    ar_pending.push_back(make_burst(f.stream, f.seq, 0, 15, 2, AXI_BURST_INCR));
    ar_pending.push_back(make_burst(26, frames[idx].seq, 0, 15, 2, AXI_BURST_INCR));
    ar_pending.push_back(make_burst(f.stream, f.seq, 64, 15, 2, AXI_BURST_INCR));
    wait_idle();
    checks++;
    if (stage_hold != '0 && !u_decomp.tag_cold_q) fail("buffer held after a hot frame's decode");
  endtask

  // Sequential bursts over COLD frames, one frame after another, with the
  // buffer answered within a few cycles as a prefetched frame is.
  task automatic measure_cold(input int unsigned mode, input int unsigned count,
                              input int unsigned beats);
    kz_frame_idx_t idx;
    kz_frame_idx_t picked          [$];
    int unsigned   total;
    int unsigned   requests_before;
    real           rate;

    clear_hot();
    for (int n = 0; n < count; n++) begin
      if (mode == MODE_RAW) make_frame(30 + n, FRAME_BYTES_MAX, 0, idx);
      else begin
        make_coded_frame(30 + n, mode, 2, (mode == MODE_LZSS) ? CONTENT_TEXT : CONTENT_SENSOR,
                         BREAK_NONE, FRAME_BYTES_MAX, idx);
      end
      swap_out(idx, 1'b0);
      picked.push_back(idx);
    end
    wait_idle();
    r_stall_percent        = 0;
    ar_gap_percent         = 0;
    check_percent          = 0;
    stage_delay_max        = 2;
    stage_stall_percent    = 0;
    stage_scribble_percent = 20;
    repeat (4) @(posedge clk);

    requests_before = stage_requests;
    read_in_order(picked, beats, total, rate);
    $display(
        "tb: sequential %0d-beat bursts over %0d COLD frames of mode %0d, %0d bytes: %0.3f bytes per cycle (%0d cycles), %0d stage requests",
        beats, count, mode, total, rate, last_r_cycle - measure_start,
        stage_requests - requests_before);
    checks++;
    if (rate < THROUGHPUT_TARGET) begin
      fail($sformatf(
           "COLD decode rate of mode %0d is %0.3f, below %0.2f", mode, rate, THROUGHPUT_TARGET));
    end
    if (stage_requests - requests_before != count) begin
      fail("a sequential read of a COLD frame asked for its buffer more than once");
    end
  endtask

  // Coded frames whose header disagrees with the entry answer SLVERR on every beat.
  task automatic coded_header_faults();
    kz_frame_idx_t idx;
    frame_c        f;
    for (int mode = MODE_LZSS; mode <= MODE_TS_LZSS; mode++) begin
      for (int bad = BAD_PAGES; bad <= BAD_TS_LENGTH; bad++) begin
        if (bad == BAD_TS_LENGTH && mode == MODE_LZSS) continue;
        make_coded_frame(44, mode, $urandom_range(0, 2),
                         (mode == MODE_LZSS) ? CONTENT_TEXT : CONTENT_SENSOR, BREAK_NONE,
                         8 * $urandom_range(40, 300), idx, bad);
        f = frames[idx];
        ar_pending.push_back(make_burst(f.stream, f.seq, 0, 15, 2, AXI_BURST_INCR));
        ar_pending.push_back(make_burst(f.stream, f.seq, 64, 15, 2, AXI_BURST_INCR));
        ar_pending.push_back(make_burst(f.stream, f.seq, f.raw_len / 2, 3, 0, AXI_BURST_INCR));
        wait_idle();
      end
    end
  endtask

  // Every fault kind in every coded mode, read whole and in sequential and
  // random bursts
  task automatic directed_breaks();
    kz_frame_idx_t idx;
    frame_c        f;
    int unsigned   offset;
    int unsigned   size;
    break_e        broken;

    r_stall_percent = 20;
    for (int mode = MODE_LZSS; mode <= MODE_TS_LZSS; mode++) begin
      for (int kind = BREAK_SHORT; kind <= BREAK_PAD; kind++) begin
        broken = break_e'(kind);
        if (broken == BREAK_DISTANCE && mode == MODE_TS) continue;
        if (broken == BREAK_PAD && mode == MODE_LZSS) continue;
        for (int n = 0; n < 3; n++) begin
          size = (n == 0) ? FRAME_BYTES_MAX : 8 * $urandom_range(1, 300);
          make_coded_frame(45 + n, mode, $urandom_range(0, 2),
                           (mode == MODE_LZSS) ? ((n == 1) ? CONTENT_TOKENS : CONTENT_TEXT)
                           : ((n == 2) ? CONTENT_WRAP : CONTENT_SENSOR),
                           broken, size, idx);
          f = frames[idx];
          for (offset = 0; offset + 64 <= f.raw_len; offset += 64) begin
            ar_pending.push_back(make_burst(f.stream, f.seq, offset, 15, 2, AXI_BURST_INCR));
          end
          offset = $urandom_range(0, f.raw_len - 1);
          ar_pending.push_back(make_burst(
                               f.stream, f.seq, offset, fit_len(offset, 7, 0), 0, AXI_BURST_INCR));
          wait_idle();
        end
      end
    end
  endtask

  // Sequential bursts over frames of one coded mode, read one frame after
  // another from a quiet start.
  task automatic measure_mode(input int unsigned mode, input int unsigned count,
                              input int unsigned beats, input content_e content);
    kz_frame_idx_t idx;
    kz_frame_idx_t picked          [$];
    int unsigned   total;
    int unsigned   restarts_before;
    real           rate;

    clear_hot();
    for (int n = 0; n < count; n++) begin
      make_coded_frame(52 + n, mode, 2, content, BREAK_NONE, FRAME_BYTES_MAX, idx);
      picked.push_back(idx);
    end
    wait_idle();
    r_stall_percent = 0;
    ar_gap_percent = 0;
    check_percent = 0;
    u_hot.stall_percent = 0;
    repeat (4) @(posedge clk);

    restarts_before = restarts;
    read_in_order(picked, beats, total, rate);
    $display(
        "tb: sequential %0d-beat bursts over %0d frames of mode %0d, %s, %0d bytes: %0.3f bytes per cycle (%0d cycles), %0d frame starts",
        beats, count, mode, content.name(), total, rate, last_r_cycle - measure_start,
        restarts - restarts_before);
    checks++;
    if (rate < THROUGHPUT_TARGET) begin
      fail($sformatf("decode rate of mode %0d is %0.3f, below %0.2f", mode, rate, THROUGHPUT_TARGET
           ));
    end
    if (restarts - restarts_before != count)
      fail("a sequential read decoded a frame more than once");
  endtask

  // The group parse reads a flag byte only once it is at hand. A restart of
  // a coded frame past its first byte fetches from the requested byte as if
  // the frame were RAW, which in a short coded frame lies past the image, in
  // words the SRAM returns unknown, and the first of those words lands in the
  // buffer as the decode starts again from the payload start. Frames of lone
  // literal groups are then read with a slow hot tier, so that the buffer is
  // empty when the last group is due and holds a stale byte with bit 0 set.
  task automatic stale_flag_test();
    kz_frame_idx_t idx;
    frame_c        f;
    int unsigned   image_bytes;
    int unsigned   pages_end;
    int unsigned   last_page;
    int unsigned   offset;
    int unsigned   tried;
    int unsigned   found;

    clear_hot();
    wait_idle();
    r_stall_percent     = 0;
    ar_gap_percent      = 0;
    u_hot.stall_percent = 0;
    found               = 0;
    tried               = 0;
    while (found < 6 && tried < 200) begin
      tried++;
      make_coded_frame(62, (found % 2 == 0) ? MODE_LZSS : MODE_TS_LZSS, $urandom_range(0, 2),
                       (found % 2 == 0) ? CONTENT_RUNS : CONTENT_SENSOR, BREAK_NONE,
                       8 * $urandom_range(20, 200), idx);
      f           = frames[idx];
      image_bytes = HDR_BYTES + f.payload_len;
      pages_end   = PAGE_BYTES * f.pages.size();
      last_page   = f.pages[f.pages.size()-1];
      offset      = (image_bytes + WORD_BYTES - 1) / WORD_BYTES * WORD_BYTES - HDR_BYTES;
      if (offset >= f.raw_len || HDR_BYTES + offset >= pages_end) begin
        swap_out(idx, 1'b0);
        continue;
      end
      found++;
      for (int k = image_bytes; k < pages_end; k++) u_hot.erase_byte(last_page, k % PAGE_BYTES);
      ar_pending.push_back(make_burst(
                           f.stream, f.seq, offset, fit_len(offset, 3, 0), 0, AXI_BURST_INCR));
      ar_pending.push_back(make_burst(f.stream, f.seq, 0, 3, 2, AXI_BURST_INCR));
      wait_idle();
      for (int k = image_bytes; k < pages_end; k++) begin
        u_hot.write_byte(last_page, k % PAGE_BYTES, 8'($urandom));
      end
      swap_out(idx, 1'b0);
    end
    checks++;
    if (found < 6) fail("no short coded frame with unwritten words to read");

    u_hot.stall_percent = 95;
    for (int n = 0; n < 8; n++) begin
      make_coded_frame(63, MODE_LZSS, 2, CONTENT_LONE, BREAK_NONE, 64 * $urandom_range(1, 8) + 1,
                       idx);
      f = frames[idx];
      for (offset = 0; offset < f.raw_len; offset += 64) begin
        ar_pending.push_back(make_burst(
                             f.stream, f.seq, offset, fit_len(offset, 63, 0), 0, AXI_BURST_INCR));
      end
      wait_idle();
      swap_out(idx, 1'b0);
    end
    u_hot.stall_percent = 0;
  endtask

  // A tier event for a frame whose request waits, in the table's answer, on
  // its way to the decompressor or in the decompressor's pending slot, must
  // leave no resume state on that frame. The burst ahead is long, so the
  // request waits.
  task automatic event_wait_test();
    kz_frame_idx_t ahead;
    kz_frame_idx_t waiting;
    frame_c        f;
    frame_c        w;

    for (int delay = 0; delay < 8; delay++) begin
      make_coded_frame(60, MODE_LZSS, 2, CONTENT_TEXT, BREAK_NONE, 1500, ahead);
      if (delay % 2 == 0) begin
        make_coded_frame(61, MODE_TS, 1, CONTENT_SENSOR, BREAK_NONE, 800, waiting);
      end else begin
        make_frame(61, 600, 0, waiting);
      end
      f = frames[ahead];
      w = frames[waiting];
      wait_idle();
      r_stall_percent = 0;
      ar_pending.push_back(make_burst(f.stream, f.seq, 0, 255, 2, AXI_BURST_INCR));
      ar_pending.push_back(make_burst(w.stream, w.seq, 0, 15, 2, AXI_BURST_INCR));
      do @(posedge clk); while (!(lookup_valid && lookup_ready && lookup.idx == waiting));
      repeat (delay) @(posedge clk);
      swap_out(waiting, 1'b1);
      wait_idle();
      checks++;
      if (u_decomp.tag_valid_q && u_decomp.tag_idx_q == waiting) begin
        fail($sformatf(
             "resume state kept for a frame whose SWAP came %0d cycles after its lookup", delay));
      end
      while (parked_pages.size() > 0) free_pages.push_back(parked_pages.pop_front());
    end
  endtask

  // A commit over the entry being read waits for the pin, and an update to
  // EMPTY waits too.
  task automatic pin_test();
    kz_frame_idx_t   idx;
    kz_frame_idx_t   again;
    frame_c          f;
    longint unsigned last_beat_cycle;
    int unsigned     retire_before;

    make_frame(51, 700, 0, idx);
    f = frames[idx];
    wait_idle();
    r_stall_percent = 85;
    ar_pending.push_back(make_burst(f.stream, f.seq, 0, 255, 0, AXI_BURST_INCR));
    wait (beats_seen > 0 && r_expect.size() < 250);

    swap_out(idx, 1'b1);
    next_seq[f.stream] = f.seq + (1 << SLOT_W);
    retire_before = retire_events;
    make_frame(f.stream, 500, 0, again);
    if (again != idx) $fatal(1, "pin test picked another entry");
    wait (r_expect.size() == 0);
    last_beat_cycle = last_r_cycle;
    checks++;
    if (commit_done_cycle <= last_beat_cycle) begin
      fail($sformatf(
           "commit done at cycle %0d while the pinned burst ran until %0d",
           commit_done_cycle,
           last_beat_cycle
           ));
    end
    repeat (2) @(posedge clk);
    if (retire_events != retire_before + 1) fail("commit over a COLD entry sent no RETIRE event");
    while (parked_pages.size() > 0) free_pages.push_back(parked_pages.pop_front());
    wait_idle();

    // the new frame and the stale sequence
    r_stall_percent = 10;
    ar_pending.push_back(make_burst(f.stream, frames[idx].seq, 0, 124, 2, AXI_BURST_INCR));
    ar_pending.push_back(make_burst(f.stream, f.seq, 0, 3, 2, AXI_BURST_INCR));
    wait_idle();

    // eviction of a pinned COLD entry
    swap_out(idx, 1'b0);
    r_stall_percent = 90;
    ar_pending.push_back(make_burst(f.stream, frames[idx].seq, 0, 63, 2, AXI_BURST_INCR));
    wait (beats_seen > 0 && r_expect.size() > 0 && r_expect.size() < 60);
    update_entry(idx, '0);
    checks++;
    if (r_expect.size() != 0) fail("pinned COLD entry emptied before its burst ended");
    frames[idx] = null;
    wait_idle();
  endtask

  // Bursts in the queue finish while the port is blocked, new ones wait.
  task automatic port_block_test();
    int unsigned sent;
    r_stall_percent = 50;
    ar_gap_percent  = 0;
    for (int n = 0; n < 12; n++) queue_random_burst();
    for (int n = 0; n < 2; n++) queue_write();
    repeat (20) @(posedge clk);
    port_block <= 1'b1;
    @(posedge clk);
    sent = bursts_sent;
    repeat (300) @(posedge clk);
    checks++;
    if (bursts_sent != sent) fail("AR taken while the port was blocked");
    port_block <= 1'b0;
    wait_idle();
  endtask

  task automatic reset_in_burst();
    r_stall_percent = 30;
    for (int n = 0; n < 20; n++) queue_random_burst();
    for (int n = 0; n < 3; n++) queue_write();
    wait (r_expect.size() > 4);
    do @(posedge clk); while (!(rvalid && rready && !rlast));
    #2;
    rst_n = 1'b0;
    #1;
    checks++;
    if (rvalid || bvalid || arready || awready || wready || lookup_valid || dec_valid
        || hot_rd_valid || commit_ready || upd_ready || tier_init_done) begin
      fail("outputs active in reset");
    end
    reset_scoreboard();
    model_reset();
    ar_pending.push_back(make_burst(3, 0, 0, 3, 2, AXI_BURST_INCR));
    queue_write();
    first_ar_pending = 1;
    first_aw_pending = 1;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    wait (tier_init_done);
    wait_idle();
    checks++;
    if (init_cycles != FRAMES) fail($sformatf("init sweep took %0d cycles", init_cycles));
    if (first_ar_pending || first_aw_pending) fail("first access not taken");
  endtask

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    errors = 0;
    checks = 0;
    port_block = 1'b0;
    r_stall_percent = 0;
    ar_gap_percent = 0;
    w_gap_percent = 0;
    b_stall_percent = 0;
    check_percent = 0;
    measure_armed = 0;
    retire_events = 0;
    restarts = 0;
    ar_queue_full = 0;
    seeks = 0;
    rewinds = 0;
    faults_seen = 0;
    overlaps = 0;
    flag_tokens = 0;
    ts_records_seen = 0;
    coded_skips = 0;
    resumes = 0;
    header_faults = 0;
    stale_reads = 0;
    r_stalls = 0;
    cold_resumes = 0;
    cold_seeks = 0;
    cold_rewinds = 0;
    cold_header_faults = 0;
    stage_requests = 0;
    stage_errors = 0;
    stage_reads = 0;
    stage_scribbles = 0;
    stage_held_waits = 0;
    bursts_sent = 0;
    beats_seen = 0;
    reset_scoreboard();
    model_reset();

    // access held from reset through the init sweep
    first_ar_pending = 1;
    first_aw_pending = 1;
    rst_n = 1'b0;
    ar_pending.push_back(make_burst(1, 0, 0, 3, 2, AXI_BURST_INCR));
    queue_write();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    wait (tier_init_done);
    wait_idle();
    checks++;
    if (init_cycles != FRAMES) fail($sformatf("init sweep took %0d cycles", init_cycles));
    if (first_ar_pending || first_aw_pending) fail("first access not taken");

    stage_delay_max = 10;
    stage_stall_percent = 20;
    stage_scribble_percent = 30;
    stage_error_percent = 50;
    build_frames(40);
    directed_errors();
    measure(16, 0, 1'b1);
    measure(256, 0, 1'b1);
    measure(16, 10, 1'b0);
    measure_mode(MODE_LZSS, 6, 16, CONTENT_TEXT);
    measure_mode(MODE_TS, 6, 16, CONTENT_SENSOR);
    measure_mode(MODE_TS_LZSS, 6, 16, CONTENT_SENSOR);
    measure_mode(MODE_TS, 2, 16, CONTENT_WILD);
    measure_mode(MODE_TS_LZSS, 2, 16, CONTENT_WILD);
    measure_mode(MODE_TS_LZSS, 2, 16, CONTENT_ECHO);
    measure_cold(MODE_RAW, 3, 16);
    measure_cold(MODE_LZSS, 3, 16);
    measure_cold(MODE_TS, 3, 16);
    measure_cold(MODE_TS_LZSS, 3, 16);
    cold_directed();
    event_wait_test();
    stale_flag_test();
    directed_breaks();
    coded_header_faults();
    run_random(600, 40);
    port_block_test();
    pin_test();
    build_frames(10);
    run_random(400, 20);
    reset_in_burst();
    build_frames(30);
    run_random(600, 30);

    // paths that the random traffic must have reached
    $display(
        "tb: decode starts %0d, seeks %0d, resumes %0d, header faults %0d, stale reads %0d, R stalls %0d",
        restarts, seeks, resumes, header_faults, stale_reads, r_stalls);
    $display("tb: %0d cycles with four ARs queued", ar_queue_full);
    $display(
        "tb: stage requests %0d, error answers %0d, buffer reads %0d, prefetch writes %0d, held waits %0d",
        stage_requests, stage_errors, stage_reads, stage_scribbles, stage_held_waits);
    $display("tb: COLD resumes %0d, seeks %0d, rewinds %0d, header faults %0d", cold_resumes,
             cold_seeks, cold_rewinds, cold_header_faults);
    if (stage_requests == 0 || stage_errors == 0 || stage_reads == 0 || stage_scribbles == 0
        || stage_held_waits == 0 || cold_resumes == 0 || cold_seeks == 0 || cold_rewinds == 0
        || cold_header_faults == 0) begin
      fail("a staging path was not reached");
    end
    $display(
        "tb: coded frames LZSS %0d, TS %0d, TS+LZSS %0d, broken %0d %0d %0d, rewinds %0d, forward skips %0d",
        coded_frames[MODE_LZSS], coded_frames[MODE_TS], coded_frames[MODE_TS_LZSS],
        broken_frames[MODE_LZSS], broken_frames[MODE_TS], broken_frames[MODE_TS_LZSS], rewinds,
        coded_skips);
    $display(
        "tb: faults met %0d, overlapping matches %0d, tokens with their flag byte %0d, TS records %0d",
        faults_seen, overlaps, flag_tokens, ts_records_seen);
    if (rewinds == 0 || coded_skips == 0 || faults_seen == 0 || overlaps == 0 || flag_tokens == 0
        || broken_frames[MODE_LZSS] == 0 || broken_frames[MODE_TS] == 0
        || broken_frames[MODE_TS_LZSS] == 0) begin
      fail("a coded decode path was not reached");
    end
    if (seeks == 0 || resumes == 0 || header_faults == 0 || stale_reads == 0 || r_stalls == 0
        || ar_queue_full == 0) begin
      fail("a decode path was not reached");
    end
    $display("tb: %0d bursts, %0d beats, %0d checks, %0d errors", bursts_sent, beats_seen, checks,
             errors);
    if (errors == 0) $display("PASS read_port");
    else $error("tb: FAIL");
    $finish;
  end

endmodule
