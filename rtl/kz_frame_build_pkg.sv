// Types of the frame builder shared by its packer and its context store.
package kz_frame_build_pkg;

  import kz_pkg::*;

  // Sizes here serve the packer, the context store and the checker, so no one module uses them all.
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned BYTE_W = $clog2(WORD_BYTES);
  localparam int unsigned POS_W = FRAME_PAGES_W + $clog2(PAGE_BYTES);  // byte position in the frame
  localparam int unsigned WPOS_W = POS_W - BYTE_W;  // word position in the frame
  localparam int unsigned GROUP_TOKENS = 8;
  localparam int unsigned GROUP_BYTES_MAX = 1 + 2 * GROUP_TOKENS;

  // Bytes from the first unwritten word on. The buffer holds at most 7
  // finished bytes below an open group of 7 tokens (15 bytes), and a working
  // copy of 24 bytes covers one more token and the flag byte that completes
  // the group.
  localparam int unsigned BUF_BYTES = 22;
  localparam int unsigned WORK_BYTES = 24;
  localparam int unsigned FILL_W = 5;
  /* verilator lint_on UNUSEDPARAM */

  // Stream context, held in a register set while the stream is active and in
  // the context RAMs otherwise
  typedef struct packed {
    logic                      lzss;        // LZSS or TS+LZSS frame
    logic [2:0]                tokens;      // tokens of the open group
    logic [6:0]                flags;       // flag bits of the open group
    logic [FILL_W-1:0]         ready;       // buffer bytes in final order, group start
    logic [FILL_W-1:0]         fill;        // buffer bytes in all
    logic [BUF_BYTES-1:0][7:0] bytes;
    logic [31:0]               crc;         // written words, in the RAMs only
    logic [WPOS_W-1:0]         wpos;        // word of buffer byte 0
    logic [PAGE_W-1:0]         cur_page;
    logic [PAGE_W-1:0]         first_page;
  } kz_fb_ctx_t;

  localparam int unsigned CTX_W = $bits(kz_fb_ctx_t);

endpackage
