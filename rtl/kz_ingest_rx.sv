// Record receiver on the AXI4-Stream port with arrival checks and chunk writes.
module kz_ingest_rx
  import kz_pkg::*;
  import kz_ingest_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic port_open_i,

    input  logic [AXIS_DATA_W-1:0] s_axis_tdata_i,
    input  logic [AXIS_KEEP_W-1:0] s_axis_tkeep_i,
    input  logic                   s_axis_tlast_i,
    input  logic [   STREAM_W-1:0] s_axis_tid_i,
    input  logic                   s_axis_tvalid_i,
    output logic                   s_axis_tready_o,

    input  logic              buf_rx_alloc_ready_i,
    input  kz_chunk_t         buf_rx_alloc_chunk_i,
    output logic              rx_buf_alloc_valid_o,
    output logic              rx_buf_link_valid_o,
    output kz_chunk_t         rx_buf_link_prev_o,
    output kz_chunk_t         rx_buf_link_read_o,
    input  kz_chunk_t         buf_rx_link_next_i,
    output kz_ingest_splice_t rx_buf_splice_o,
    output logic              rx_buf_room_o,
    output logic              rx_buf_desc_valid_o,
    output kz_ingest_desc_t   rx_buf_desc_o,

    output logic                   rx_ram_wr_valid_o,
    output logic [ BUF_ADDR_W-1:0] rx_ram_wr_addr_o,
    output logic [AXIS_DATA_W-1:0] rx_ram_wr_data_o,
    output logic [AXIS_DATA_W-1:0] rx_ram_wr_mask_o,

    output logic rx_accepted_o,
    output logic rx_drop_format_o,
    output logic rx_drop_tid_o,
    output logic rx_idle_o
);

  // ==========================================================================
  // RECORD IN PROGRESS
  // ==========================================================================
  // A record in progress always holds its first chunk. A record that failed a
  // check keeps only that chunk and swallows its remaining beats, so a TID
  // change can hand the chunk straight to the new record.
  logic                         busy_q;
  logic                         busy_d;
  logic                         bad_q;
  logic                         bad_d;
  logic      [    STREAM_W-1:0] stream_q;
  logic      [ REC_BEATS_W-1:0] beats_q;
  logic      [ REC_BEATS_W-1:0] beats_d;
  kz_chunk_t                    first_q;
  kz_chunk_t                    first_d;
  kz_chunk_t                    last_q;
  kz_chunk_t                    last_d;
  logic                         record_en;

  logic                         beat;
  logic                         tid_change;
  logic                         starts;
  logic      [ REC_BEATS_W-1:0] beat_index;
  logic      [CHUNK_WORD_W-1:0] word_index;
  logic                         keep_full;
  logic                         keep_last_ok;
  logic                         fail_keep;
  logic                         fail_start;
  logic                         fail_cont;
  logic      [             2:0] beat_bytes;
  logic      [REC_CHUNKS_W-1:0] held_chunks;
  logic                         need_chunk;

  assign beat       = s_axis_tvalid_i && s_axis_tready_o;
  assign tid_change = busy_q && (s_axis_tid_i != stream_q);
  assign starts     = !busy_q || tid_change;
  assign beat_index = starts ? '0 : beats_q;
  assign word_index = beat_index[CHUNK_WORD_W-1:0];

  // ==========================================================================
  // ARRIVAL CHECKS
  // ==========================================================================
  assign keep_full  = s_axis_tkeep_i == 4'b1111;

  always_comb begin
    unique case (s_axis_tkeep_i)
      4'b0001, 4'b0011, 4'b0111, 4'b1111: keep_last_ok = 1'b1;
      default:                            keep_last_ok = 1'b0;
    endcase
  end

  always_comb begin
    unique case (s_axis_tkeep_i)
      4'b0001: beat_bytes = 3'd1;
      4'b0011: beat_bytes = 3'd2;
      4'b0111: beat_bytes = 3'd3;
      default: beat_bytes = 3'd4;
    endcase
  end

  // Over 256 bytes shows as a 65th beat. Under 4 bytes is a single short beat.
  // A start and a continuation are checked apart, so that the late TID
  // compare only chooses between the two.
  assign fail_keep = s_axis_tlast_i ? !keep_last_ok : !keep_full;
  assign fail_start = fail_keep || (s_axis_tlast_i && !keep_full);
  assign fail_cont  = fail_keep || (beats_q >= REC_BEATS_W'(RECORD_MAX / 4))
                    || (s_axis_tlast_i && (beats_q == '0) && !keep_full);

  assign held_chunks = bad_q ? REC_CHUNKS_W'(1)
                     : REC_CHUNKS_W'(((beats_q - 1'b1) >> CHUNK_WORD_W) + 1'b1);

  // ==========================================================================
  // FLOW CONTROL
  // ==========================================================================
  // The next beat needs a fresh chunk when no record is open or the open
  // record has filled its last chunk. A TID change reuses the first chunk.
  assign need_chunk = !busy_q || (!bad_q && (beats_q[CHUNK_WORD_W-1:0] == '0));

  assign s_axis_tready_o = port_open_i && (buf_rx_alloc_ready_i || !need_chunk);
  assign rx_buf_room_o = s_axis_tvalid_i && port_open_i && need_chunk && !buf_rx_alloc_ready_i;

  // ==========================================================================
  // BEAT ACTIONS
  // ==========================================================================
  kz_chunk_t beat_chunk;
  logic      write_beat;
  logic      push_record;
  logic      splice_all;
  logic      splice_tail;

  always_comb begin
    busy_d               = busy_q;
    bad_d                = bad_q;
    beats_d              = beats_q;
    first_d              = first_q;
    last_d               = last_q;
    beat_chunk           = last_q;
    write_beat           = 1'b0;
    push_record          = 1'b0;
    splice_all           = 1'b0;
    splice_tail          = 1'b0;
    rx_buf_alloc_valid_o = 1'b0;
    rx_buf_link_valid_o  = 1'b0;
    rx_drop_format_o     = 1'b0;
    rx_drop_tid_o        = 1'b0;
    rx_accepted_o        = 1'b0;

    if (beat) begin
      // new record, fresh or after a TID change. A start while a record is in
      // progress is a TID change, so busy_q stands for tid_change here.
      if (starts) begin
        rx_drop_tid_o = busy_q;
        if (s_axis_tlast_i && fail_start) begin
          rx_drop_format_o = 1'b1;
          splice_all       = busy_q;
          busy_d           = 1'b0;
        end else begin
          beat_chunk           = busy_q ? first_q : buf_rx_alloc_chunk_i;
          rx_buf_alloc_valid_o = !busy_q;
          splice_tail          = busy_q && (held_chunks > REC_CHUNKS_W'(1));
          first_d              = beat_chunk;
          last_d               = beat_chunk;
          write_beat           = !fail_start;
          if (s_axis_tlast_i) begin
            push_record   = 1'b1;
            rx_accepted_o = 1'b1;
            busy_d        = 1'b0;
          end else begin
            busy_d  = 1'b1;
            bad_d   = fail_start;
            beats_d = REC_BEATS_W'(1);
          end
        end

        // continuation of a failed record
      end else if (bad_q) begin
        if (s_axis_tlast_i) begin
          rx_drop_format_o = 1'b1;
          splice_all       = 1'b1;
          busy_d           = 1'b0;
        end

        // failure on this beat
      end else if (fail_cont) begin
        if (s_axis_tlast_i) begin
          rx_drop_format_o = 1'b1;
          splice_all       = 1'b1;
          busy_d           = 1'b0;
        end else begin
          bad_d       = 1'b1;
          splice_tail = held_chunks > REC_CHUNKS_W'(1);
          last_d      = first_q;
        end

        // good continuation
      end else begin
        if (beats_q[CHUNK_WORD_W-1:0] == '0) begin
          beat_chunk           = buf_rx_alloc_chunk_i;
          rx_buf_alloc_valid_o = 1'b1;
          rx_buf_link_valid_o  = 1'b1;
          last_d               = buf_rx_alloc_chunk_i;
        end
        write_beat = 1'b1;
        beats_d    = beats_q + 1'b1;
        if (s_axis_tlast_i) begin
          push_record   = 1'b1;
          rx_accepted_o = 1'b1;
          busy_d        = 1'b0;
        end
      end
    end
  end

  assign record_en = beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= 1'b0;
      bad_q    <= 1'b0;
      stream_q <= '0;
      beats_q  <= '0;
      first_q  <= '0;
      last_q   <= '0;
    end else if (record_en) begin
      busy_q   <= busy_d;
      bad_q    <= bad_d;
      stream_q <= s_axis_tid_i;
      beats_q  <= beats_d;
      first_q  <= first_d;
      last_q   <= last_d;
    end
  end

  // ==========================================================================
  // BUFFER PORTS
  // ==========================================================================
  assign rx_buf_link_prev_o = last_q;
  assign rx_buf_link_read_o = first_q;

  always_comb begin
    rx_buf_splice_o       = '0;
    rx_buf_splice_o.valid = splice_all || splice_tail;
    rx_buf_splice_o.first = splice_all ? first_q : buf_rx_link_next_i;
    rx_buf_splice_o.last  = last_q;
    rx_buf_splice_o.count = splice_all ? held_chunks : held_chunks - 1'b1;
  end

  assign rx_ram_wr_valid_o = write_beat;
  assign rx_ram_wr_addr_o  = {beat_chunk, word_index};
  assign rx_ram_wr_data_o  = s_axis_tdata_i;

  always_comb begin
    for (int unsigned i = 0; i < AXIS_KEEP_W; i++) begin
      rx_ram_wr_mask_o[8*i+:8] = {8{s_axis_tkeep_i[i]}};
    end
  end

  always_comb begin
    rx_buf_desc_o        = '0;
    rx_buf_desc_o.stream = s_axis_tid_i;
    rx_buf_desc_o.len    = RECORD_LEN_W'({beat_index, 2'b00}) + RECORD_LEN_W'(beat_bytes);
    rx_buf_desc_o.first  = starts ? beat_chunk : first_q;
    rx_buf_desc_o.last   = beat_chunk;
  end

  assign rx_buf_desc_valid_o = push_record;
  assign rx_idle_o           = !busy_q;

endmodule
