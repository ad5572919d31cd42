module sq_tb_reach_mon (
    input logic i_clk,
    input logic i_rst_n,
    input logic [1:0] i_land_valid,
    input logic [1:0] i_land_ready,
    input sq_pkg::hbuf_wr_t [1:0] i_land,
    input logic [1:0] i_land_pop,
    input sq_pkg::hbuf_wr_t [1:0] i_land_head,
    input logic i_ch_rd_en,
    input logic [sq_pkg::CH_SLOT_W-1:0] i_ch_rd_slot,
    input logic [sq_pkg::CH_WORD_W-1:0] i_ch_rd_word,
    input logic [1:0] i_smp_rd_en,
    input logic [1:0][sq_pkg::SMP_ADDR_W-1:0] i_smp_rd_addr,
    input logic [2:0] i_landing_hit,
    input logic i_record_reading,
    input logic [sq_pkg::GROUP_W-1:0] i_record_group,
    input logic i_term
);
  import sq_pkg::*;
  import sq_tb_pkg::*;

  localparam int KEYS = 2048;

  longint unsigned pushed_at[KEYS];
  logic reading_r;

  function automatic int key(hbuf_sel_e sel, logic [SMP_ADDR_W-1:0] addr);
    return int'(sel) * 1024 + int'(addr);
  endfunction

  // cycles a word waits in a landing queue, and the youngest word read by the array
  always @(posedge i_clk) begin
    longint unsigned waited;
    longint unsigned age;
    if (i_rst_n) begin
      for (int q = 0; q < 2; q++) begin
        if (i_land_pop[q]) begin
          waited = cycle - pushed_at[key(i_land_head[q].sel, i_land_head[q].addr)];
          if (waited > landing_wait_max) landing_wait_max = waited;
        end
      end
      if (i_ch_rd_en) begin
        age = cycle - pushed_at[key(HBUF_CHAN, {i_ch_rd_slot, i_ch_rd_word})];
        if (age < read_age_min) read_age_min = age;
      end
      for (int p = 0; p < 2; p++) begin
        if (i_smp_rd_en[p]) begin
          age = cycle - pushed_at[key(HBUF_SMP, i_smp_rd_addr[p])];
          if (age < read_age_min) read_age_min = age;
        end
      end
      for (int q = 0; q < 2; q++) begin
        if (i_land_valid[q] && i_land_ready[q]) pushed_at[key(i_land[q].sel, i_land[q].addr)] = cycle;
      end
      if (|i_landing_hit) landing_hits++;
    end
  end

  // record reads started, and terminations that arrive during one
  always @(posedge i_clk) begin
    reading_r <= i_rst_n && i_record_reading;
    if (i_rst_n && i_record_reading && !reading_r) record_reads++;
    if (i_rst_n && i_record_reading && i_term) begin
      record_read_terms++;
      record_read_term_group = int'(i_record_group);
    end
  end

  final
    $display("landing queues: longest wait %0d cycles, youngest word read %0d cycles after its landing write, %0d reads from a queue",
             landing_wait_max, read_age_min, landing_hits);

endmodule
