module sq_tb_fetch_mon (
    input logic i_clk,
    input logic i_rst_n,

    // array issue slot and the scheduler's next command
    input logic i_slot_valid,
    input logic i_cmd_valid,
    input logic i_running,
    input logic [sq_pkg::GROUP_W-1:0] i_groups,
    input logic [sq_pkg::GROUP_W-1:0] i_det_group,
    input logic [sq_pkg::GROUP_W-1:0] i_flt_group,
    input logic i_det_landed,
    input logic i_window_open,
    input logic [sq_pkg::GROUP_W-1:0] i_gram_group,
    input logic [sq_pkg::GROUP_W-1:0] i_chan_landed,
    input logic i_mat_free,

    // sample fetch requests against the fetch table
    input logic i_fetch_valid,
    input logic i_fetch_ready,
    input sq_pkg::fetch_kind_e i_fetch_kind,
    input logic [7:0] i_smp_count
);
  import sq_pkg::*;
  import sq_tb_pkg::*;

  logic idle;
  logic sample_wait;
  logic channel_wait;

  // The array has nothing queued or running, and the oldest work it could take waits for data.
  // A precoding or detection pass counts when its filter is formed and only its samples are
  // missing, a Gram pass when a matrix slot is free and its channel block is missing.
  assign idle = i_running && !i_slot_valid && !i_cmd_valid;
  assign sample_wait = idle && i_det_group < i_groups && i_flt_group > i_det_group && !i_window_open &&
      !i_det_landed;
  assign channel_wait = idle && !sample_wait && i_gram_group < i_groups && i_gram_group >= i_chan_landed &&
      i_mat_free;

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (sample_wait) sample_wait_cycles++;
      if (channel_wait) channel_wait_cycles++;
      if (i_running && !i_mat_free) matrix_full_cycles++;
      if (i_fetch_valid && !i_fetch_ready && i_fetch_kind == FETCH_SMP) fetch_full_cycles++;
      if (int'(i_smp_count) > fetch_peak) fetch_peak = int'(i_smp_count);
    end
  end

endmodule
