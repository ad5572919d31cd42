module sq_tb_array_mon (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_cmd_valid,
    input logic i_cmd_ready,
    input sq_pkg::array_cmd_t i_cmd,
    input sq_pkg::array_dl_cmd_t i_dl_cmd,
    input logic i_norm_valid,
    input sq_pkg::norm_beat_t i_norm,
    input logic i_job_end,
    input logic i_job_start,
    input logic [sq_pkg::EPOCH_W-1:0] i_job_epoch,
    input logic i_seq_valid,
    input sq_pkg::array_cmd_t i_seq_cmd
);
  import sq_pkg::*;
  import sq_tb_pkg::*;

  int kind, previous;

  always_comb begin
    case (i_cmd.phase)
      PH_DL_GRAM: kind = i_cmd.retry ? CMD_DL_RETRY : CMD_DL_GRAM;
      PH_DL_FILTER: kind = i_dl_cmd.flt_pass == DLF_NORM ? CMD_NORM : CMD_WRITE;
      PH_PRECODE: kind = CMD_PRECODE;
      default: kind = CMD_OTHER;
    endcase
  end

  // accepted commands by kind, and the kind that came before each retry
  always @(posedge i_clk) begin
    if (!i_rst_n) previous <= CMD_OTHER;
    else if (i_cmd_valid && i_cmd_ready) begin
      array_cmds[kind]++;
      array_cmd_at[kind] = cycle;
      if (kind == CMD_DL_RETRY) retry_after[previous]++;
      previous <= kind;
    end
    if (i_rst_n && i_norm_valid) begin
      norm_beats++;
      norm_group_beats[i_norm.group]++;
    end
    if (i_rst_n && i_job_end && i_seq_valid && i_seq_cmd.epoch == i_job_epoch) seq_busy_ends++;
    if (i_rst_n && i_job_start && i_seq_valid) seq_busy_starts++;
  end

endmodule
