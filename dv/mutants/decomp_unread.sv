// Every run starts in reset
module decomp_starts_in_reset (
    input logic clk_i,
    input logic rst_ni
);
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end
endmodule

// rd_stale_q is written by every load before the grant or in-flight stage reads it
module decomp_rd_stale_unread (
    input logic clk_i,
    input logic rst_ni,
    input logic load_header,
    input logic load_data,
    input logic rd_grant,
    input logic infl_valid_q
);
  logic written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) written_q <= 1'b0;
    else if (load_header || load_data) written_q <= 1'b1;
  end

  always_comb begin
    if (rst_ni && (rd_grant || infl_valid_q)) assert (written_q);
  end
endmodule

// job_error_q is written by the job start that makes the job valid
module decomp_job_error_unread (
    input logic clk_i,
    input logic rst_ni,
    input logic job_start,
    input logic hdr_done,
    input logic hdr_ok,
    input logic job_valid_q
);
  logic written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) written_q <= 1'b0;
    else if (job_start || (hdr_done && !hdr_ok)) written_q <= 1'b1;
  end

  always_comb begin
    if (rst_ni && job_valid_q) assert (written_q);
  end
endmodule

bind kz_decomp decomp_starts_in_reset u_starts_in_reset (.*);
bind kz_decomp decomp_job_error_unread u_job_error_unread (.*);
bind kz_decomp_fetch decomp_rd_stale_unread u_rd_stale_unread (.*);
