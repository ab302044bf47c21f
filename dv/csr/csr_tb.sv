module csr_tb;
  import nsy_pkg::*;

  import "DPI-C" function int reg_count();
  import "DPI-C" function int reg_offset(input int i);
  import "DPI-C" function int reg_reset(input int i);
  import "DPI-C" function int reg_mask(input int i);
  import "DPI-C" function int reg_access(input int i);
  import "DPI-C" function int reg_class(input int i);
  import "DPI-C" function string reg_name(input int i);
  import "DPI-C" function int reserved_count();
  import "DPI-C" function int reserved_base(input int i);
  import "DPI-C" function int reserved_size(input int i);
  import "DPI-C" function int access_ro();
  import "DPI-C" function int access_rw();
  import "DPI-C" function int access_wo();
  import "DPI-C" function int access_w1c();
  import "DPI-C" function int class_mode();
  import "DPI-C" function int block_id();
  import "DPI-C" function int offset_command();
  import "DPI-C" function int offset_irq_status();
  import "DPI-C" function int offset_irq_enable();
  import "DPI-C" function int offset_stamp_lo();
  import "DPI-C" function int offset_stamp_hi();
  import "DPI-C" function int offset_id();

  `include "csr_expect.svh"

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [APB_ADDR_W-1:0] paddr = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [APB_DATA_W-1:0] pwdata = '0;
  logic [APB_DATA_W/8-1:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  nsy_cfg_t csr_all_cfg;
  ain_sts_t ain_sup_sts = '0;
  ddc_sts_t ddc_sup_sts = '0;
  pol_sts_t pol_sup_sts = '0;
  tr_sts_t tr_sup_sts = '0;
  eq_sts_t eq_sup_sts = '0;
  cfe_sts_t cfe_sup_sts = '0;
  cpe_sts_t cpe_sup_sts = '0;
  fsy_sts_t fsy_sup_sts = '0;
  llr_sts_t llr_sup_sts = '0;
  sup_sts_t sup_csr_sts = '0;

  int passed = 0;
  int failed = 0;

  logic [31:0] pend[int unsigned];
  logic [31:0] act[int unsigned];
  logic [31:0] mask[int unsigned];
  int unsigned rw_list[$];
  int unsigned ro_list[$];

  always #1 clk = ~clk;

  nsy_csr dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .paddr      (paddr),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .pprot      (pprot),
      .prdata     (prdata),
      .pready     (pready),
      .pslverr    (pslverr),
      .irq        (irq),
      .csr_all_cfg(csr_all_cfg),
      .ain_sup_sts(ain_sup_sts),
      .ddc_sup_sts(ddc_sup_sts),
      .pol_sup_sts(pol_sup_sts),
      .tr_sup_sts (tr_sup_sts),
      .eq_sup_sts (eq_sup_sts),
      .cfe_sup_sts(cfe_sup_sts),
      .cpe_sup_sts(cpe_sup_sts),
      .fsy_sup_sts(fsy_sup_sts),
      .llr_sup_sts(llr_sup_sts),
      .sup_csr_sts(sup_csr_sts)
  );

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endfunction

  function automatic logic [1023:0] random_bits();
    logic [1023:0] bits;
    for (int i = 0; i < 32; i++) begin
      bits[32*i+:32] = $urandom;
    end
    return bits;
  endfunction

  function automatic logic [31:0] byte_mask(input logic [3:0] strb);
    logic [31:0] m;
    for (int b = 0; b < 4; b++) begin
      m[8*b+:8] = {8{strb[b]}};
    end
    return m;
  endfunction

  task automatic apb(input bit write, input int unsigned addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err,
                     output int waits);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr[15:0];
    pwdata = data;
    pstrb = write ? strb : 4'b0000;
    pprot = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    @(posedge clk);
    while (!pready) begin
      waits++;
      @(posedge clk);
    end
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic reg_write(input int unsigned addr, input logic [31:0] data, input logic [3:0] strb,
                           input bit expect_err);
    logic [31:0] rdata;
    logic err;
    int waits;
    apb(1'b1, addr, data, strb, rdata, err, waits);
    check(err == expect_err, $sformatf("write 0x%04x error %0d", addr, err));
    check(waits == 0, $sformatf("write 0x%04x took %0d wait states", addr, waits));
    if (!expect_err && pend.exists(addr)) begin
      pend[addr] = ((pend[addr] & ~byte_mask(strb)) | (data & byte_mask(strb))) & mask[addr];
    end
  endtask

  task automatic reg_read(input int unsigned addr, output logic [31:0] rdata, input bit expect_err);
    logic err;
    int   waits;
    apb(1'b0, addr, '0, '0, rdata, err, waits);
    check(err == expect_err, $sformatf("read 0x%04x error %0d", addr, err));
    check(waits == 0, $sformatf("read 0x%04x took %0d wait states", addr, waits));
    if (expect_err) begin
      check(rdata == '0, $sformatf("failed read 0x%04x returned 0x%08x", addr, rdata));
    end
  endtask

  task automatic read_expect(input int unsigned addr, input logic [31:0] value, input string what);
    logic [31:0] rdata;
    reg_read(addr, rdata, 1'b0);
    check(rdata == value, $sformatf(
          "%s: 0x%04x read 0x%08x, expected 0x%08x", what, addr, rdata, value));
  endtask

  function automatic bit is_mapped(input int unsigned addr);
    for (int i = 0; i < reg_count(); i++) begin
      if (reg_offset(i) == int'(addr)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic nsy_cfg_t expected_cfg();
    nsy_cfg_t cfg;
    cfg = expect_cfg(act);
    cfg.retune = csr_all_cfg.retune;
    cfg.stats_snapshot = csr_all_cfg.stats_snapshot;
    return cfg;
  endfunction

  task automatic check_cfg(input string what);
    check(csr_all_cfg == expected_cfg(), {what, ": csr_all_cfg differs from the register table"});
  endtask

  task automatic randomize_status();
    logic [1023:0] bits;
    bits = random_bits();
    ain_sup_sts = bits[$bits(ain_sts_t)-1:0];
    bits = random_bits();
    ddc_sup_sts = bits[$bits(ddc_sts_t)-1:0];
    bits = random_bits();
    pol_sup_sts = bits[$bits(pol_sts_t)-1:0];
    bits = random_bits();
    tr_sup_sts = bits[$bits(tr_sts_t)-1:0];
    bits = random_bits();
    eq_sup_sts = bits[$bits(eq_sts_t)-1:0];
    bits = random_bits();
    cfe_sup_sts = bits[$bits(cfe_sts_t)-1:0];
    bits = random_bits();
    cpe_sup_sts = bits[$bits(cpe_sts_t)-1:0];
    bits = random_bits();
    fsy_sup_sts = bits[$bits(fsy_sts_t)-1:0];
    bits = random_bits();
    llr_sup_sts = bits[$bits(llr_sts_t)-1:0];
    bits = random_bits();
    sup_csr_sts = bits[$bits(sup_sts_t)-1:0];
    sup_csr_sts.ev_lock = 1'b0;
    sup_csr_sts.ev_loss = 1'b0;
    sup_csr_sts.ev_fade_on = 1'b0;
    sup_csr_sts.ev_fade_off = 1'b0;
    sup_csr_sts.ev_expire = 1'b0;
    sup_csr_sts.ev_timeout = 1'b0;
    sup_csr_sts.ev_stamp = 1'b0;
    tr_sup_sts.slip = 1'b0;
    cpe_sup_sts.slip = 1'b0;
  endtask

  task automatic model_reset();
    foreach (pend[addr]) begin
      for (int i = 0; i < reg_count(); i++) begin
        if (reg_offset(i) == int'(addr)) begin
          pend[addr] = reg_reset(i);
          act[addr]  = reg_reset(i);
        end
      end
    end
  endtask

  task automatic retune();
    foreach (pend[addr]) begin
      act[addr] = pend[addr];
    end
  endtask

  // cause pulses for one clock
  task automatic pulse_cause(input int bit_index);
    @(negedge clk);
    case (bit_index)
      0: sup_csr_sts.ev_lock = 1'b1;
      1: sup_csr_sts.ev_loss = 1'b1;
      2: sup_csr_sts.ev_fade_on = 1'b1;
      3: sup_csr_sts.ev_fade_off = 1'b1;
      4: sup_csr_sts.ev_expire = 1'b1;
      5: sup_csr_sts.ev_timeout = 1'b1;
      6: sup_csr_sts.ev_stamp = 1'b1;
      7: llr_sup_sts.drop_count = llr_sup_sts.drop_count + 1;
      default: tr_sup_sts.slip = 1'b1;
    endcase
    @(negedge clk);
    sup_csr_sts.ev_lock = 1'b0;
    sup_csr_sts.ev_loss = 1'b0;
    sup_csr_sts.ev_fade_on = 1'b0;
    sup_csr_sts.ev_fade_off = 1'b0;
    sup_csr_sts.ev_expire = 1'b0;
    sup_csr_sts.ev_timeout = 1'b0;
    sup_csr_sts.ev_stamp = 1'b0;
    tr_sup_sts.slip = 1'b0;
  endtask

  initial begin
    logic [31:0] rdata;
    logic err;
    int waits;
    int unsigned addr;
    int unsigned irq_addr;
    int unsigned cmd_addr;
    logic [63:0] stamp_a;
    logic [63:0] stamp_b;

    rst_n = 1'b0;
    void'($urandom(32'h5eed_c5a1));
    irq_addr = offset_irq_status();
    cmd_addr = offset_command();

    for (int i = 0; i < reg_count(); i++) begin
      addr = reg_offset(i);
      if (reg_access(i) == access_rw()) begin
        pend[addr] = reg_reset(i);
        act[addr]  = reg_reset(i);
        mask[addr] = reg_mask(i);
        rw_list.push_back(addr);
      end else if (reg_access(i) == access_ro()) begin
        ro_list.push_back(addr);
      end
    end
    check(UNMAPPED_FIELDS == 0, {"nsy_cfg_t fields without a register: ", UNMAPPED_NAMES});

    // reset with a stray access held on the bus
    psel = 1'b1;
    penable = 1'b1;
    paddr = 16'(offset_id());
    repeat (4) begin
      @(posedge clk);
      check(!pready && !pslverr && prdata == '0, "slave answers in reset");
    end

    // first clock after reset is a setup clock
    @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    @(posedge clk);
    check(!pready, "ready in the setup clock after reset");
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    check(pready && !pslverr && prdata == block_id(), "access in the first clock after reset");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;

    // reset values
    for (int i = 0; i < reg_count(); i++) begin
      addr = reg_offset(i);
      if (reg_access(i) == access_wo()) begin
        reg_read(addr, rdata, 1'b1);
      end else if (reg_access(
              i
          ) != access_ro() || reg_name(
              i
          ) == "ID" || reg_name(
              i
          ) == "VERSION") begin
        read_expect(addr, reg_reset(i), {"reset value of ", reg_name(i)});
      end
    end
    check_cfg("after reset");
    check(!irq, "irq after reset");

    // field masks
    foreach (rw_list[k]) begin
      addr = rw_list[k];
      reg_write(addr, 32'hFFFF_FFFF, 4'hF, 1'b0);
      read_expect(addr, mask[addr], "all ones");
      reg_write(addr, 32'h0, 4'hF, 1'b0);
      read_expect(addr, 32'h0, "all zeros");
    end

    // byte strobes
    foreach (rw_list[k]) begin
      addr = rw_list[k];
      for (int b = 0; b < 4; b++) begin
        reg_write(addr, $urandom, 4'(1 << b), 1'b0);
        read_expect(addr, pend[addr], $sformatf("strobe %0d", b));
      end
    end

    // tunables apply at once, mode registers wait for the retune
    foreach (rw_list[k]) begin
      addr = rw_list[k];
      reg_write(addr, $urandom, 4'hF, 1'b0);
    end
    foreach (rw_list[k]) begin
      for (int i = 0; i < reg_count(); i++) begin
        if (reg_offset(i) == int'(rw_list[k]) && reg_class(i) != class_mode()) begin
          act[rw_list[k]] = pend[rw_list[k]];
        end
      end
    end
    check_cfg("before retune");
    check(!csr_all_cfg.retune, "retune before the command");

    reg_write(cmd_addr, 32'h1, 4'h2, 1'b0);
    repeat (2) begin
      @(negedge clk);
      check(!csr_all_cfg.retune, "retune without its strobe");
    end
    check_cfg("command without strobe");

    reg_write(cmd_addr, 32'h1, 4'h1, 1'b0);
    check(csr_all_cfg.retune, "retune pulse in the clock after the command");
    check_cfg("with the retune pulse");
    @(negedge clk);
    check(!csr_all_cfg.retune, "retune pulse longer than one clock");
    check_cfg("in the clock after the retune pulse");
    retune();
    @(negedge clk);
    check_cfg("two clocks after the retune pulse");

    // failed transfers change nothing
    for (int r = 0; r < reserved_count(); r++) begin
      reg_read(reserved_base(r), rdata, 1'b1);
      reg_write(reserved_base(r), $urandom, 4'hF, 1'b1);
      reg_read(reserved_base(r) + reserved_size(r) - 4, rdata, 1'b1);
      reg_write(reserved_base(r) + reserved_size(r) - 4, $urandom, 4'hF, 1'b1);
    end
    for (int n = 0; n < 200; n++) begin
      addr = $urandom & 32'hFFFC;
      if (!is_mapped(addr)) begin
        if (n % 2 == 0) reg_read(addr, rdata, 1'b1);
        else reg_write(addr, $urandom, 4'hF, 1'b1);
      end
    end
    foreach (ro_list[k]) begin
      reg_write(ro_list[k], $urandom, 4'hF, 1'b1);
    end
    read_expect(offset_id(), block_id(), "ID after writes");
    reg_read(cmd_addr, rdata, 1'b1);
    foreach (rw_list[k]) begin
      read_expect(rw_list[k], pend[rw_list[k]], "after failed transfers");
    end
    check_cfg("after failed transfers");

    // interrupts
    reg_write(offset_irq_enable(), 32'h0, 4'hF, 1'b0);
    for (int b = 0; b < 9; b++) begin
      pulse_cause(b);
    end
    read_expect(irq_addr, 32'h1FF, "every cause");
    check(!irq, "irq while disabled");
    reg_write(offset_irq_enable(), 32'h1FF, 4'hF, 1'b0);
    @(negedge clk);
    check(irq, "irq two clocks after enabling");
    reg_write(irq_addr, 32'h0000_010F, 4'h1, 1'b0);
    read_expect(irq_addr, 32'h1F0, "clear of the strobed byte");
    reg_write(irq_addr, 32'h0000_01F0, 4'h3, 1'b0);
    read_expect(irq_addr, 32'h0, "clear of two bytes");
    @(negedge clk);
    check(!irq, "irq after clearing");

    // a cause in the clearing clock wins
    pulse_cause(0);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = 16'(irq_addr);
    pwdata = 32'h1;
    pstrb = 4'h1;
    @(negedge clk);
    penable = 1'b1;
    sup_csr_sts.ev_lock = 1'b1;
    @(posedge clk);
    check(pready, "ready for the clearing write");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    sup_csr_sts.ev_lock = 1'b0;
    read_expect(irq_addr, 32'h1, "cause against clear");
    reg_write(irq_addr, 32'h1, 4'h1, 1'b0);
    read_expect(irq_addr, 32'h0, "clear after the race");

    // status registers
    for (int round = 0; round < 3; round++) begin
      randomize_status();
      foreach (ro_list[k]) begin
        if (ro_list[k] != offset_stamp_hi()) begin
          read_expect(ro_list[k], expect_sts(
                      ro_list[k],
                      ain_sup_sts,
                      ddc_sup_sts,
                      pol_sup_sts,
                      tr_sup_sts,
                      eq_sup_sts,
                      cfe_sup_sts,
                      cpe_sup_sts,
                      fsy_sup_sts,
                      llr_sup_sts,
                      sup_csr_sts
                      ), "status");
        end
      end
    end
    reg_write(irq_addr, 32'h1FF, 4'h3, 1'b0);

    stamp_a = {$urandom, $urandom};
    stamp_b = {$urandom, $urandom};
    sup_csr_sts.stamp_time = stamp_a;
    read_expect(offset_stamp_lo(), stamp_a[31:0], "stamp low");
    sup_csr_sts.stamp_time = stamp_b;
    read_expect(offset_stamp_hi(), stamp_a[63:32], "stamp high held");
    read_expect(offset_stamp_lo(), stamp_b[31:0], "next stamp low");
    read_expect(offset_stamp_hi(), stamp_b[63:32], "next stamp high");

    // back to back write and read
    addr = rw_list[rw_list.size()-1];
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = 16'(addr);
    pwdata = 32'h00A5_5A5A;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    check(!pready, "ready in the next setup clock");
    penable = 1'b0;
    pwrite  = 1'b0;
    pstrb   = 4'h0;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    check(pready && prdata == (32'h00A5_5A5A & mask[addr]), "read right after a write");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pend[addr] = 32'h00A5_5A5A & mask[addr];

    // random traffic
    for (int n = 0; n < 400; n++) begin
      addr = rw_list[$urandom_range(rw_list.size()-1)];
      if ($urandom_range(1)) begin
        reg_write(addr, $urandom, 4'($urandom), 1'b0);
      end else begin
        read_expect(addr, pend[addr], "random traffic");
      end
    end

    // reset in the access phase of a write
    addr = rw_list[$urandom_range(rw_list.size()-1)];
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = 16'(addr);
    pwdata = 32'h3C3C_C3C3;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    rst_n   = 1'b0;
    repeat (3) begin
      @(posedge clk);
      check(!pready && !pslverr, "ready in reset during an access");
    end
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    check(!pready, "wait state after reset in an access");
    @(posedge clk);
    check(pready && !pslverr, "access completes after reset");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    model_reset();
    retune();
    pend[addr] = 32'h3C3C_C3C3 & mask[addr];
    if (addr != offset_irq_enable()) begin
      for (int i = 0; i < reg_count(); i++) begin
        if (reg_offset(i) == int'(addr) && reg_class(i) != class_mode()) act[addr] = pend[addr];
      end
    end else begin
      act[addr] = pend[addr];
    end
    foreach (rw_list[k]) begin
      read_expect(rw_list[k], pend[rw_list[k]], "after reset in an access");
    end
    check_cfg("after reset in an access");
    read_expect(irq_addr, 32'h0, "interrupt status after reset");

    // reset in the access phase of a read
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 16'(offset_id());
    @(negedge clk);
    penable = 1'b1;
    rst_n   = 1'b0;
    @(posedge clk);
    check(!pready, "ready in reset during a read");
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    check(!pready, "wait state after reset in a read");
    @(posedge clk);
    check(pready && prdata == block_id(), "read completes after reset");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;

    repeat (4) @(negedge clk);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "csr test failed");
    end
    $finish;
  end

endmodule
