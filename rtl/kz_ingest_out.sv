// Beat path: reads dispatched records from the buffer and sends OPEN, DATA and CLOSE beats.
module kz_ingest_out
  import kz_pkg::*;
  import kz_ingest_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            class_out_valid_i,
    input  logic            class_out_ram_busy_i,
    input  kz_ingest_work_t class_out_work_i,
    output logic            out_class_ready_o,
    output logic            out_class_rec_start_o,
    output logic            out_class_close_done_o,

    output logic                   out_ram_rd_valid_o,
    output logic [ BUF_ADDR_W-1:0] out_ram_rd_addr_o,
    input  logic [AXIS_DATA_W-1:0] ram_out_rdata_i,

    output kz_chunk_t         out_buf_link_read_o,
    input  kz_chunk_t         buf_out_link_next_i,
    output kz_ingest_splice_t out_buf_splice_o,

    output kz_beat_t beat_o,
    output logic     beat_valid_o,
    input  logic     beat_ready_i,

    output logic out_idle_o
);

  localparam int unsigned TOKEN_COUNT_W = $clog2(TOKEN_DEPTH + 1);

  // ==========================================================================
  // WORK QUEUE
  // ==========================================================================
  logic                                       work_valid;
  logic                                       work_pop;
  kz_ingest_work_t                            work;
  logic            [$clog2(WORK_DEPTH+1)-1:0] work_count;

  kz_fifo #(
      .WIDTH($bits(kz_ingest_work_t)),
      .DEPTH(WORK_DEPTH)
  ) u_work_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (class_out_valid_i),
      .in_ready_o (out_class_ready_o),
      .in_data_i  (class_out_work_i),
      .out_valid_o(work_valid),
      .out_ready_i(work_pop),
      .out_data_o (work),
      .count_o    (work_count)
  );

  // ==========================================================================
  // FETCH
  // ==========================================================================
  // One token per cycle: a CLOSE, an OPEN, or a buffer word read. The first
  // word of a record is read straight from the work queue head so that
  // records follow each other without a gap.
  logic                                 rec_active_q;
  logic                                 rec_active_d;
  logic             [     STREAM_W-1:0] rec_stream_q;
  logic             [ RECORD_LEN_W-1:0] rec_left_q;
  logic             [ RECORD_LEN_W-1:0] rec_left_d;
  kz_chunk_t                            rec_chunk_q;
  kz_chunk_t                            rec_chunk_d;
  logic             [ CHUNK_WORD_W-1:0] rec_word_q;
  logic                                 rec_en;
  logic                                 open_sent_q;
  logic                                 open_sent_d;
  logic                                 open_sent_en;

  logic                                 credit;
  logic             [TOKEN_COUNT_W-1:0] token_count;
  logic                                 fetch_valid_q;
  kz_ingest_token_t                     fetch_token_q;
  logic                                 issue;
  kz_ingest_token_t                     issue_token;
  logic                                 issue_word;

  logic                                 word_first;
  logic             [     STREAM_W-1:0] word_stream;
  logic             [ RECORD_LEN_W-1:0] word_left;
  kz_chunk_t                            word_chunk;
  logic             [ CHUNK_WORD_W-1:0] word_index;
  logic                                 word_last;
  logic                                 chunk_done;

  assign credit = (TOKEN_COUNT_W + 1)'(token_count) + (TOKEN_COUNT_W + 1)'(fetch_valid_q)
                < (TOKEN_COUNT_W + 1)'(TOKEN_DEPTH);

  // Word source: the record in progress, else the work queue head
  assign word_first = !rec_active_q;
  assign word_stream = rec_active_q ? rec_stream_q : work.stream;
  assign word_left = rec_active_q ? rec_left_q : work.len;
  assign word_chunk = rec_active_q ? rec_chunk_q : work.first;
  assign word_index = rec_active_q ? rec_word_q : '0;
  assign word_last = word_left <= RECORD_LEN_W'(4);
  assign chunk_done = word_last || (word_index == CHUNK_WORD_W'(CHUNK_WORDS - 1));

  always_comb begin
    issue = 1'b0;
    issue_word = 1'b0;
    work_pop = 1'b0;
    open_sent_d = open_sent_q;
    open_sent_en = 1'b0;
    issue_token = '0;
    issue_token.stream = word_stream;
    issue_token.kind = BEAT_DATA;
    issue_token.payload = work.info;
    issue_token.last_byte = word_last ? 2'(word_left - 1'b1) : 2'd3;
    issue_token.rec_first = word_first;
    issue_token.rec_last = word_last;

    // A timestamp read of the classifier takes the buffer port for a cycle
    if (credit && !class_out_ram_busy_i) begin
      if (rec_active_q) begin
        issue      = 1'b1;
        issue_word = 1'b1;
      end else if (work_valid) begin
        issue = 1'b1;
        if (work.close) begin
          issue_token.kind = BEAT_CLOSE;
          work_pop         = 1'b1;
        end else if (work.open && !open_sent_q) begin
          issue_token.kind = BEAT_OPEN;
          open_sent_d      = 1'b1;
          open_sent_en     = 1'b1;
        end else begin
          issue_word   = 1'b1;
          work_pop     = 1'b1;
          open_sent_d  = 1'b0;
          open_sent_en = open_sent_q;
        end
      end
    end
  end

  assign rec_en       = issue_word;
  assign rec_active_d = !word_last;
  assign rec_left_d   = word_left - RECORD_LEN_W'(4);
  assign rec_chunk_d  = chunk_done ? buf_out_link_next_i : word_chunk;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_active_q <= 1'b0;
      rec_stream_q <= '0;
      rec_left_q   <= '0;
      rec_chunk_q  <= '0;
      rec_word_q   <= '0;
    end else if (rec_en) begin
      rec_active_q <= rec_active_d;
      rec_stream_q <= word_stream;
      rec_left_q   <= rec_left_d;
      rec_chunk_q  <= rec_chunk_d;
      rec_word_q   <= word_index + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_sent_q <= 1'b0;
    end else if (open_sent_en) begin
      open_sent_q <= open_sent_d;
    end
  end

  // Buffer read and chunk release
  assign out_ram_rd_valid_o  = issue_word;
  assign out_ram_rd_addr_o   = {word_chunk, word_index};
  assign out_buf_link_read_o = word_chunk;

  always_comb begin
    out_buf_splice_o       = '0;
    out_buf_splice_o.valid = issue_word && chunk_done;
    out_buf_splice_o.first = word_chunk;
    out_buf_splice_o.last  = word_chunk;
    out_buf_splice_o.count = REC_CHUNKS_W'(1);
  end

  // Read data arrives one cycle after the address
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q <= 1'b0;
    end else if (issue || fetch_valid_q) begin
      fetch_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_token_q <= '0;
    end else if (issue) begin
      fetch_token_q <= issue_token;
    end
  end

  // ==========================================================================
  // TOKEN QUEUE
  // ==========================================================================
  kz_ingest_token_t token_in;
  logic             token_in_ready;
  logic             token_valid;
  logic             token_pop;
  kz_ingest_token_t token;

  always_comb begin
    token_in = fetch_token_q;
    if (fetch_token_q.kind == BEAT_DATA) begin
      token_in.payload = INFO_W'(ram_out_rdata_i);
    end
  end

  kz_fifo #(
      .WIDTH($bits(kz_ingest_token_t)),
      .DEPTH(TOKEN_DEPTH)
  ) u_token_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fetch_valid_q),
      .in_ready_o (token_in_ready),
      .in_data_i  (token_in),
      .out_valid_o(token_valid),
      .out_ready_i(token_pop),
      .out_data_o (token),
      .count_o    (token_count)
  );

  // ==========================================================================
  // BEAT REGISTER
  // ==========================================================================
  // A buffer word leaves as one or two beats, bytes 0 and 1, then bytes 2
  // and 3. Records start at a word boundary, so byte i of a record is in
  // lane i mod 2.
  kz_beat_t beat_q;
  kz_beat_t beat_d;
  logic     beat_valid_q;
  logic     beat_load;
  logic     half_q;
  logic     half_d;
  logic     half_en;
  logic     token_done;
  logic     last_here;

  assign beat_load  = token_valid && (!beat_valid_q || beat_ready_i);
  assign last_here  = half_q == token.last_byte[1];
  assign token_done = (token.kind != BEAT_DATA) || last_here;
  assign token_pop  = beat_load && token_done;
  assign half_d     = !token_done;
  assign half_en    = beat_load;

  always_comb begin
    beat_d        = '0;
    beat_d.kind   = token.kind;
    beat_d.stream = token.stream;
    if (token.kind == BEAT_DATA) begin
      beat_d.lane_valid   = (last_here && !token.last_byte[0]) ? 2'b01 : 2'b11;
      // The byte after a record's end was never written, so it is zeroed
      beat_d.lane[0].data = token.payload[16*half_q+:8];
      if (beat_d.lane_valid[1]) begin
        beat_d.lane[1].data = token.payload[16*half_q+8+:8];
      end
      beat_d.lane[0].rec_first = token.rec_first && !half_q;
      beat_d.lane[0].rec_last  = token.rec_last && last_here && !token.last_byte[0];
      beat_d.lane[1].rec_last  = token.rec_last && last_here && token.last_byte[0];
    end else begin
      beat_d.info = kz_frame_info_t'(token.payload);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_q <= 1'b0;
    end else if (half_en) begin
      half_q <= half_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else if (beat_load || (beat_valid_q && beat_ready_i)) begin
      beat_valid_q <= beat_load;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (beat_load) begin
      beat_q <= beat_d;
    end
  end

  assign beat_o = beat_q;
  assign beat_valid_o = beat_valid_q;

  // ==========================================================================
  // EVENTS
  // ==========================================================================
  assign out_class_rec_start_o = beat_load && beat_d.kind == BEAT_DATA && beat_d.lane[0].rec_first;
  assign out_class_close_done_o = beat_valid_q && beat_ready_i && beat_q.kind == BEAT_CLOSE;
  assign out_idle_o = !work_valid && !rec_active_q && !fetch_valid_q && !token_valid
                    && !beat_valid_q;

  logic unused_out;
  assign unused_out = ^{token_in_ready, work_count};

endmodule
