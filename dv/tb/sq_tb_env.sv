package sq_tb_env_pkg;
  import sq_tb_pkg::*;

  // test sequences run as methods, so Verilator compiles each once instead of at every call
  class sq_tb_env;
    virtual sq_tb_sys_if sys;
    sq_tb_apb_driver apb;
    int dim;

    function new(virtual sq_tb_sys_if sys, virtual sq_tb_apb_if apb_bus, int dim);
      this.sys = sys;
      this.dim = dim;
      apb = new(apb_bus);
    endfunction

    // apb access with the one wait state of the interface chapter
    task automatic apb_write(input bit [11:0] addr, input bit [31:0] data, input bit [3:0] strb,
                             output bit err);
      apb.write(addr, data, strb, err);
    endtask

    task automatic apb_read(input bit [11:0] addr, output bit [31:0] data, output bit err);
      apb.read(addr, data, err);
    endtask

    task automatic write_reg(input bit [11:0] addr, input bit [31:0] value);
      apb.write_reg(addr, value);
    endtask

    task automatic read_reg(input bit [11:0] addr, output bit [31:0] value);
      apb.read_reg(addr, value);
    endtask

    task automatic expect_slverr(input bit [11:0] addr, input bit write);
      bit err;
      bit [31:0] value = 0;
      string kind;
      if (write) apb_write(addr, 32'hffff_ffff, 4'hf, err);
      else apb_read(addr, value, err);
      kind = write ? "write" : "read";
      if (!err) fail($sformatf("apb %s 0x%03h: pslverr expected", kind, addr));
      if (!write && value != 0) fail($sformatf("apb read 0x%03h: unmapped read returned 0x%08h", addr, value));
    endtask

    task automatic wait_cycles(input longint unsigned cycles);
      repeat (cycles) @(negedge sys.i_clk);
    endtask

    task automatic wait_irq(input longint unsigned max_cycles, output longint waited);
      longint unsigned count = 0;
      while (!sys.irq && count < max_cycles) begin
        @(negedge sys.i_clk);
        count++;
      end
      waited = sys.irq ? longint'(count) : -1;
    endtask

    // cycle in which the last reset ended, where the bus models start counting
    longint unsigned reset_release;

    task automatic hold_reset(input int cycles);
      sys.rst_n = 1'b0;
      apb.idle();
      repeat (cycles) @(negedge sys.i_clk);
      release_reset();
    endtask

    function automatic void release_reset();
      sys.rst_n = 1'b1;
      reset_release = cycle;
      apb.release_cycle = cycle;
    endfunction

    task automatic reset_then_write(input int cycles, input bit [11:0] addr, input bit [31:0] data,
                                    output bit err);
      hold_reset(cycles);
      apb_write(addr, data, 4'hf, err);
    endtask

    task automatic reset_then_read(input int cycles, input bit [11:0] addr, output bit [31:0] data,
                                   output bit err);
      hold_reset(cycles);
      apb_read(addr, data, err);
    endtask

    function automatic void set_watchdog(longint unsigned cycles);
      sys.watchdog_at = cycle + cycles;
    endfunction

    // ring driver
    longint unsigned ring_base;
    int ring_log2;
    int ring_head;

    function automatic longint unsigned desc_addr(int index);
      return ring_base + longint'(DESC_BYTES) * index;
    endfunction

    task automatic read_tail(output int tail);
      bit [31:0] value;
      read_reg(REG_RING_TAIL, value);
      tail = int'(value & RING_INDEX_MASK);
    endtask

    task automatic ring_setup(input longint unsigned base, input int log2);
      ring_base = base;
      ring_log2 = log2;
      write_reg(REG_RING_BASE_LO, base[31:0]);
      write_reg(REG_RING_BASE_HI, base[63:32]);
      write_reg(REG_RING_SIZE, 32'(log2));
      read_tail(ring_head);
      write_reg(REG_RING_HEAD, 32'(ring_head));
    endtask

    task automatic enable(input bit on);
      write_reg(REG_CTRL, on ? CTRL_ENABLE : 32'h0);
    endtask

    task automatic request_abort();
      write_reg(REG_CTRL, CTRL_ABORT);
    endtask

    // fills the entry at the head, the block sees it after kick
    function automatic longint unsigned post_raw(bit [7:0] bytes[64]);
      longint unsigned addr = desc_addr(ring_head);
      for (int i = 0; i < DESC_BYTES; i++) memory.write8(addr + longint'(i), bytes[i]);
      ring_head = (ring_head + 1) & ((1 << ring_log2) - 1);
      return addr;
    endfunction

    function automatic longint unsigned post_desc(sq_tb_job job);
      bit [7:0] bytes[64];
      job.encode(bytes);
      return post_raw(bytes);
    endfunction

    task automatic kick();
      write_reg(REG_RING_HEAD, 32'(ring_head));
    endtask

    // waits for the interrupt and clears what it found
    task automatic wait_irq_status(input longint unsigned max_cycles, output longint waited,
                                   output bit [31:0] status);
      wait_irq(max_cycles, waited);
      status = 0;
      if (waited < 0) return;
      read_reg(REG_IRQ_STATUS, status);
      write_reg(REG_IRQ_STATUS, status);
    endtask

    task automatic wait_idle(input longint unsigned max_cycles, output longint waited);
      longint unsigned start = cycle;
      bit [31:0] value;
      waited = -1;
      while (cycle - start < max_cycles) begin
        read_reg(REG_STATUS, value);
        if ((value & STATUS_IDLE) != 0) begin
          waited = longint'(cycle - start);
          return;
        end
        wait_cycles(16);
      end
    endtask

    task automatic read_err_addr(output longint unsigned addr);
      bit [31:0] low, high;
      read_reg(REG_ERR_ADDR_LO, low);
      read_reg(REG_ERR_ADDR_HI, high);
      addr = {high, low};
    endtask

    `include "sq_tb_tests.svh"
  endclass

endpackage
