// Per-stream frame state of the classifier: open, pending and age bitmaps, sequences and status.
module kz_ingest_streams
  import kz_pkg::*;
  import kz_ingest_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input logic    [31:0] cfg_timeout_i,
    input kz_cmd_t        cmd_i,
    input logic           power_flush_i,
    input logic           power_stopped_i,

    input logic                      class_streams_open_i,
    input logic                      class_streams_close_i,
    input logic                      class_streams_block_i,
    input logic                      class_streams_unblock_i,
    input logic       [STREAM_W-1:0] class_streams_stream_i,
    input logic       [STREAM_W-1:0] class_streams_close_stream_i,
    input logic       [STREAM_W-1:0] class_streams_head_stream_i,
    input logic       [STREAM_W-1:0] class_streams_next_stream_i,
    input kz_mode_e                  class_streams_mode_i,
    input kz_window_e                class_streams_window_i,

    output logic                   streams_class_open_o,
    output logic       [SEQ_W-1:0] streams_class_next_seq_o,
    output kz_mode_e               streams_class_head_mode_o,
    output kz_mode_e               streams_class_next_mode_o,
    output logic       [SEQ_W-1:0] streams_class_close_seq_o,
    output kz_mode_e               streams_class_close_mode_o,
    output kz_window_e             streams_class_close_window_o,

    output logic [ STREAMS-1:0] streams_class_open_map_o,
    output logic                streams_class_pend_o,
    output logic                streams_class_pend_late_o,
    output logic [STREAM_W-1:0] streams_class_pend_stream_o,

    input  logic                             status_req_valid_i,
    input  logic              [STREAM_W-1:0] status_req_stream_i,
    output logic                             status_rsp_valid_o,
    output kz_stream_status_t                status_rsp_o,

    output logic streams_class_busy_o,
    output logic streams_class_wake_o
);

  // ==========================================================================
  // BITMAPS
  // ==========================================================================
  logic [STREAMS-1:0] open_q;
  logic [STREAMS-1:0] open_d;
  logic [STREAMS-1:0] pend_q;
  logic [STREAMS-1:0] pend_d;
  logic [STREAMS-1:0] age_q;
  logic [STREAMS-1:0] age_d;
  logic [STREAMS-1:0] blocked_q;
  logic [STREAMS-1:0] blocked_d;
  logic               bitmap_en;

  logic [STREAMS-1:0] stream_bit;
  logic [STREAMS-1:0] open_set;
  logic [STREAMS-1:0] close_set;
  logic [STREAMS-1:0] flush_set;
  logic [STREAMS-1:0] open_pend;
  logic               open_any_q;
  logic               pend_any_q;

  assign stream_bit = STREAMS'(1) << class_streams_stream_i;
  assign open_set   = class_streams_open_i ? stream_bit : '0;
  assign close_set  = class_streams_close_i ? (STREAMS'(1) << class_streams_close_stream_i) : '0;
  assign open_pend  = pend_q & open_q;

  // Flush commands mark the frames open at that moment. A command is
  // registered first, which keeps the command port out of the bitmap
  // enables, and so marks the frames open a cycle after it.
  logic                flush_all_q;
  logic                flush_one_q;
  logic [STREAM_W-1:0] flush_stream_q;
  logic                flush_cmd;
  logic                flush_cmd_en;

  assign flush_cmd    = (cmd_i.op == CMD_FLUSH_ALL) || (cmd_i.op == CMD_FLUSH);
  assign flush_cmd_en = flush_cmd || flush_all_q || flush_one_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_all_q <= 1'b0;
      flush_one_q <= 1'b0;
    end else if (flush_cmd_en) begin
      flush_all_q <= cmd_i.op == CMD_FLUSH_ALL;
      flush_one_q <= cmd_i.op == CMD_FLUSH;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_stream_q <= '0;
    end else if (flush_cmd) begin
      flush_stream_q <= cmd_i.arg[FRAME_IDX_W-1-:STREAM_W];
    end
  end

  always_comb begin
    flush_set = '0;
    if (flush_all_q) begin
      flush_set = '1;
    end else if (flush_one_q) begin
      flush_set = STREAMS'(1) << flush_stream_q;
    end
  end

  // ==========================================================================
  // AGE EPOCH
  // ==========================================================================
  // The epoch counter runs only while a frame is open. At each epoch end the
  // frames already marked old are closed and every open frame is marked, so
  // a frame closes between one and two timeouts after it opened.
  localparam int unsigned EPOCH_W = 32;
  localparam int unsigned EPOCH_SEGMENT_W = 8;
  localparam int unsigned EPOCH_SEGMENTS = EPOCH_W / EPOCH_SEGMENT_W;

  logic [       EPOCH_W-1:0] epoch_left_q;  // cycles left in the epoch, this one included
  logic [       EPOCH_W-1:0] epoch_left_d;
  logic [       EPOCH_W-1:0] epoch_left_down;
  logic                      epoch_load;
  logic                      epoch_count;
  logic [EPOCH_SEGMENTS-1:0] epoch_segment_en;
  logic                      epoch_restart;
  logic                      epoch_end_q;
  logic                      epoch_end_d;
  logic                      epoch_end;

  // A new timeout takes effect a cycle after it is written
  logic [       EPOCH_W-1:0] timeout_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timeout_q <= '0;
    end else if (timeout_q != cfg_timeout_i) begin
      timeout_q <= cfg_timeout_i;
    end
  end

  // The epoch restarts when the first frame opens, at its end, and when the
  // timeout was just enabled or lowered below the cycles left. With no frame
  // open the counter holds, since only the restart at the next open counts.
  // While the block is stopped the counter and the end flag hold, and an end
  // flag already raised waits, so the stopped cycles do not age a frame.
  assign epoch_restart = !open_any_q || epoch_end || (epoch_left_q == '0)
                       || (epoch_left_q > timeout_q);

  // The counter runs down, so that the epoch end is known a cycle ahead from
  // compares with constants and comes from a register, not from a 32-bit
  // compare in front of every bitmap update. A flag raised while no frame is
  // open has no effect, since only open frames are marked.
  always_comb begin
    epoch_load   = 1'b0;
    epoch_count  = 1'b0;
    epoch_left_d = timeout_q;
    epoch_end_d  = epoch_left_q == 32'd2;
    if (power_stopped_i) begin
      epoch_end_d = epoch_end_q;
    end else if (!open_any_q && !class_streams_open_i) begin
      epoch_end_d = 1'b0;
    end else if (timeout_q == '0) begin
      epoch_load   = epoch_left_q != '0;
      epoch_left_d = '0;
      epoch_end_d  = 1'b0;
    end else if (epoch_restart) begin
      epoch_load  = epoch_left_q != timeout_q;
      epoch_end_d = timeout_q == 32'd1;
    end else begin
      epoch_count = 1'b1;
    end
  end

  // Counted in bytes, each higher byte enabled only on a borrow into it, so
  // that a running epoch moves few flops a cycle.
  assign epoch_left_down = epoch_left_q - 1'b1;

  for (genvar k = 0; k < EPOCH_SEGMENTS; k++) begin : g_epoch
    if (k == 0) begin : g_low
      assign epoch_segment_en[k] = epoch_load || epoch_count;
    end else begin : g_high
      assign epoch_segment_en[k] = epoch_load
                                 || (epoch_count && (epoch_left_q[EPOCH_SEGMENT_W*k-1:0] == '0));
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        epoch_left_q[EPOCH_SEGMENT_W*k+:EPOCH_SEGMENT_W] <= '0;
      end else if (epoch_segment_en[k]) begin
        epoch_left_q[EPOCH_SEGMENT_W*k+:EPOCH_SEGMENT_W] <=
            epoch_load ? epoch_left_d[EPOCH_SEGMENT_W*k+:EPOCH_SEGMENT_W]
                       : epoch_left_down[EPOCH_SEGMENT_W*k+:EPOCH_SEGMENT_W];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_end_q <= 1'b0;
    end else if (epoch_end_d != epoch_end_q) begin
      epoch_end_q <= epoch_end_d;
    end
  end

  assign epoch_end = epoch_end_q && !power_stopped_i;

  // ==========================================================================
  // UPDATE
  // ==========================================================================
  assign open_d = (open_q | open_set) & ~close_set;
  assign pend_d = (pend_q | (flush_set & open_q) | (epoch_end ? age_q & open_q : '0)) & ~close_set;
  assign age_d = (epoch_end ? open_q : age_q) & ~close_set & ~open_set;
  assign blocked_d = class_streams_block_i ? (blocked_q | stream_bit)
                   : class_streams_unblock_i ? (blocked_q & ~stream_bit) : blocked_q;
  assign bitmap_en = class_streams_open_i || class_streams_close_i || (flush_set != '0)
                   || epoch_end || class_streams_block_i || class_streams_unblock_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q     <= '0;
      pend_q     <= '0;
      age_q      <= '0;
      blocked_q  <= '0;
      open_any_q <= 1'b0;
      pend_any_q <= 1'b0;
    end else if (bitmap_en) begin
      open_q     <= open_d;
      pend_q     <= pend_d;
      age_q      <= age_d;
      blocked_q  <= blocked_d;
      open_any_q <= open_d != '0;
      pend_any_q <= (pend_d & open_d) != '0;
    end
  end

  // Sequence and active settings, written at frame open
  logic       [SEQ_W-1:0] next_seq_q[STREAMS];
  kz_mode_e               mode_q    [STREAMS];
  kz_window_e             window_q  [STREAMS];

  for (genvar s = 0; s < STREAMS; s++) begin : g_stream
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        next_seq_q[s] <= '0;
        mode_q[s]     <= MODE_RAW;
        window_q[s]   <= WINDOW_128;
      end else if (open_set[s]) begin
        next_seq_q[s] <= next_seq_q[s] + 1'b1;
        mode_q[s]     <= class_streams_mode_i;
        window_q[s]   <= class_streams_window_i;
      end
    end
  end

  // ==========================================================================
  // LOOKUPS
  // ==========================================================================
  assign streams_class_open_o         = open_q[class_streams_stream_i];
  assign streams_class_next_seq_o     = next_seq_q[class_streams_stream_i];
  assign streams_class_head_mode_o    = mode_q[class_streams_head_stream_i];
  assign streams_class_next_mode_o    = mode_q[class_streams_next_stream_i];
  assign streams_class_close_seq_o    = next_seq_q[class_streams_close_stream_i] - 1'b1;
  assign streams_class_close_mode_o   = mode_q[class_streams_close_stream_i];
  assign streams_class_close_window_o = window_q[class_streams_close_stream_i];
  assign streams_class_open_map_o     = open_q;
  // The power flush is taken as a level, not marked in pend_q, so that it
  // ends with the request: a frame still open at the answer stays open. It
  // only chooses between results of the bitmaps, so that the port does not
  // reach the bitmap reductions. A waiting record's dispatch sees the flush a
  // cycle late, as if it had come after the dispatch, which keeps the port
  // out of the frame open.
  logic flush_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= 1'b0;
    end else if (flush_q != power_flush_i) begin
      flush_q <= power_flush_i;
    end
  end

  assign streams_class_pend_o        = pend_any_q || (power_flush_i && open_any_q);
  assign streams_class_pend_late_o   = pend_any_q || (flush_q && open_any_q);
  assign streams_class_pend_stream_o = power_flush_i ? lowest64(open_q) : lowest64(open_pend);

  // ==========================================================================
  // STREAM STATUS
  // ==========================================================================
  kz_stream_status_t status_q;
  kz_stream_status_t status_d;
  logic              status_valid_q;

  always_comb begin
    status_d          = '0;
    status_d.next_seq = next_seq_q[status_req_stream_i];
    status_d.blocked  = blocked_q[status_req_stream_i];
    status_d.window   = window_q[status_req_stream_i];
    status_d.mode     = mode_q[status_req_stream_i];
    status_d.open     = open_q[status_req_stream_i];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_valid_q <= 1'b0;
    end else if (status_req_valid_i || status_valid_q) begin
      status_valid_q <= status_req_valid_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else if (status_req_valid_i) begin
      status_q <= status_d;
    end
  end

  assign status_rsp_valid_o = status_valid_q;
  assign status_rsp_o = status_q;

  // ==========================================================================
  // POWER
  // ==========================================================================
  // A flush command still to mark its frames, or an epoch end that closes
  // old frames, is a close on its way, so the block is not quiescent.
  assign streams_class_busy_o = flush_all_q || flush_one_q
                              || (epoch_end && ((age_q & open_q) != '0));

  // Flops that move with no request at the ports
  assign streams_class_wake_o = (!power_stopped_i
                                 && ((open_any_q && ((timeout_q != '0) || (epoch_left_q != '0)))
                                     || epoch_end_q))
                              || status_valid_q || flush_q
                              || flush_all_q || flush_one_q || (timeout_q != cfg_timeout_i);

  logic unused_cmd;
  assign unused_cmd = ^cmd_i.arg[SLOT_W-1:0];

endmodule
