`ifdef NSY_CSR_ICARUS
`timescale 1ns / 10ps
`define CSR_TB_OUT(name) dut_``name
`else
`define CSR_TB_OUT(name) name
`endif

module csr_tb;
  import nsy_pkg::*;

`ifdef NSY_CSR_ICARUS
  `include "csr_table.svh"
`else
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
  import "DPI-C" function int class_tunable();
  import "DPI-C" function int class_control();
  import "DPI-C" function int block_id();
  import "DPI-C" function int offset_command();
  import "DPI-C" function int offset_irq_status();
  import "DPI-C" function int offset_irq_enable();
  import "DPI-C" function int offset_stamp_lo();
  import "DPI-C" function int offset_stamp_hi();
  import "DPI-C" function int offset_id();
`endif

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
  logic ain_csr_valid = 1'b0;
  smp_beat_t ain_csr_beat = '0;
  logic ddc_csr_valid = 1'b0;
  smp_beat_t ddc_csr_beat = '0;
  logic pol_csr_valid = 1'b0;
  smp_beat_t pol_csr_beat = '0;
  logic tr_csr_valid = 1'b0;
  t2_beat_t tr_csr_beat = '0;
  logic cpe_csr_valid = 1'b0;
  sym_beat_t cpe_csr_beat = '0;
  eq_tap_req_t csr_eq_tap;

  // The zero-delay netlist changes its outputs within the clock edge, racing the testbench
  // processes woken by that edge. They see the outputs a tenth of a clock late, so they take
  // the values from before the edge as they do on the RTL.
`ifdef NSY_CSR_ICARUS
  logic [APB_DATA_W-1:0] dut_prdata;
  logic dut_pready;
  logic dut_pslverr;
  logic dut_irq;
  nsy_cfg_t dut_csr_all_cfg;
  eq_tap_req_t dut_csr_eq_tap;
  assign #0.2 prdata = dut_prdata;
  assign #0.2 pready = dut_pready;
  assign #0.2 pslverr = dut_pslverr;
  assign #0.2 irq = dut_irq;
  assign #0.2 csr_all_cfg = dut_csr_all_cfg;
  assign #0.2 csr_eq_tap = dut_csr_eq_tap;
`endif
  eq_tap_rsp_t eq_csr_tap;

  int passed = 0;
  int failed = 0;

  // register copies by byte offset, fixed arrays so that Icarus takes them too
  localparam int unsigned REG_SPACE = 32'h1000;
  logic [31:0] pend[REG_SPACE];
  logic [31:0] act[REG_SPACE];
  logic [31:0] mask[REG_SPACE];
  bit rw_reg[REG_SPACE];

  `include "csr_expect.svh"

  int unsigned rw_list[$];
  int unsigned ro_list[$];

  always #1 clk = ~clk;

  // completing clocks and snapshot pulses, numbered alike
  longint tb_clock = 0;
  longint done_clock = -1;
  longint snapshot_clock = -1;

  // equalizer tap window: the testbench answers as nsy_eq and logs the requests
  localparam int unsigned TAPS_BASE = 32'h1000;
  localparam int unsigned TAP_STATUS = 32'h049C;
  logic [31:0] tap_seed = 32'h1234_5678;
  bit tap_pending = 1'b0;
  logic tap_flush = 1'b0;
  longint tap_snap_clock[$];
  longint tap_load_clock[$];
  longint tap_write_clock[$];
  logic [$bits(eq_tap_req_t)-1:0] tap_write_request[$];

  function automatic logic [EQ_TAP_W-1:0] tap_word(input int unsigned index, input bit rail);
    logic [31:0] mix;
    mix = tap_seed ^ (index * 32'h9E37_79B1) ^ (rail ? 32'h5BD1_E995 : 32'h0);
    mix = mix ^ (mix >> 13);
    return mix[EQ_TAP_W-1:0];
  endfunction

  // nsy_eq registers the entry of the index it is shown
  logic [EQ_TAP_W-1:0] tap_read_re;
  logic [EQ_TAP_W-1:0] tap_read_im;

  always @(posedge clk) begin
    tap_read_re <= csr_eq_tap.index < 5'd28 ? tap_word(csr_eq_tap.index, 1'b0) : '0;
    tap_read_im <= csr_eq_tap.index < 5'd28 ? tap_word(csr_eq_tap.index, 1'b1) : '0;
  end

  always_comb begin
    eq_csr_tap = '0;
    eq_csr_tap.load_pending = tap_pending;
    eq_csr_tap.data_re = tap_read_re;
    eq_csr_tap.data_im = tap_read_im;
  end

  // capture taps: random beats, and the selected samples with their clocks
  localparam int unsigned CAPTURE_BASE = 32'h8000;
  localparam int unsigned CAPTURE_CTRL = 32'h0800;
  localparam int unsigned CAPTURE_STATUS = 32'h0804;
  bit taps_on = 1'b0;
  int tap_sel = 0;
  bit tap_stream = 1'b0;
  logic [SMP_PER_BEAT*20-1:0] tap_line[$];
  longint tap_clock[$];
  logic [SYM_PER_BEAT*20-1:0] symbol_half[$];
  longint symbol_clock[$];
  int arms_on_half_row = 0;
  bit flush_noise = 1'b0;
  longint flush_clock[$];
  int flushes_on_half_row = 0;
  int triggers_on_half_row = 0;

  function automatic logic [SMP_PER_BEAT*20-1:0] line_of(input cplx_t [SMP_PER_BEAT-1:0] x,
                                                        input cplx_t [SMP_PER_BEAT-1:0] y);
    return tap_stream ? y : x;
  endfunction

  // Every record of tb_clock is taken in this process, ahead of the increment. Icarus may run
  // another process woken by the same edge after it, one clock late.
  always @(posedge clk) begin
    if (psel && penable && pready) done_clock = tb_clock;
    if (csr_all_cfg.stats_snapshot) snapshot_clock = tb_clock;
    if (csr_eq_tap.snap) tap_snap_clock.push_back(tb_clock);
    if (csr_eq_tap.load) tap_load_clock.push_back(tb_clock);
    if (csr_eq_tap.write != '0) begin
      tap_write_clock.push_back(tb_clock);
      tap_write_request.push_back(csr_eq_tap);
    end
`ifndef NSY_CSR_NETLIST
    if (tap_sel == 4 && dut.u_capture.csr_capture_arm && cpe_csr_valid && dut.u_capture.symbol_upper_q)
      arms_on_half_row++;
    if (tap_sel == 4 && tap_flush && dut.u_capture.symbol_upper_q && dut.u_capture.capture_csr_busy)
      flushes_on_half_row++;
`endif
    if (tap_flush) flush_clock.push_back(tb_clock);
    case (tap_sel)
      0: if (ain_csr_valid) begin
        tap_line.push_back(line_of(ain_csr_beat.x, ain_csr_beat.y));
        tap_clock.push_back(tb_clock);
      end
      1: if (ddc_csr_valid) begin
        tap_line.push_back(line_of(ddc_csr_beat.x, ddc_csr_beat.y));
        tap_clock.push_back(tb_clock);
      end
      2: if (pol_csr_valid) begin
        tap_line.push_back(line_of(pol_csr_beat.x, pol_csr_beat.y));
        tap_clock.push_back(tb_clock);
      end
      3: if (tr_csr_valid) begin
        tap_line.push_back(line_of(tr_csr_beat.x, tr_csr_beat.y));
        tap_clock.push_back(tb_clock);
      end
      default: if (cpe_csr_valid) begin
        symbol_half.push_back(tap_stream ? cpe_csr_beat.y : cpe_csr_beat.x);
        symbol_clock.push_back(tb_clock);
      end
    endcase
    tb_clock++;
  end

  always @(negedge clk) begin
    logic [1023:0] bits;
    if (taps_on) begin
      bits = random_bits();
      ain_csr_beat <= bits[$bits(smp_beat_t)-1:0];
      ain_csr_valid <= ($urandom_range(3) != 0);
      bits = random_bits();
      ddc_csr_beat <= bits[$bits(smp_beat_t)-1:0];
      ddc_csr_valid <= ($urandom_range(3) != 0);
      bits = random_bits();
      pol_csr_beat <= bits[$bits(smp_beat_t)-1:0];
      pol_csr_valid <= ($urandom_range(3) != 0);
      bits = random_bits();
      tr_csr_beat <= bits[$bits(t2_beat_t)-1:0];
      tr_csr_valid <= ($urandom_range(3) != 0);
      bits = random_bits();
      cpe_csr_beat <= bits[$bits(sym_beat_t)-1:0];
      cpe_csr_valid <= ($urandom_range(1) == 0);
      if (flush_noise) tap_flush <= ($urandom_range(79) == 0);
    end else begin
      ain_csr_valid <= 1'b0;
      ddc_csr_valid <= 1'b0;
      pol_csr_valid <= 1'b0;
      tr_csr_valid  <= 1'b0;
      cpe_csr_valid <= 1'b0;
    end
  end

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
      .prdata     (`CSR_TB_OUT(prdata)),
      .pready     (`CSR_TB_OUT(pready)),
      .pslverr    (`CSR_TB_OUT(pslverr)),
      .irq        (`CSR_TB_OUT(irq)),
      .csr_all_cfg(`CSR_TB_OUT(csr_all_cfg)),
      .ain_sup_sts(ain_sup_sts),
      .ddc_sup_sts(ddc_sup_sts),
      .pol_sup_sts(pol_sup_sts),
      .tr_sup_sts (tr_sup_sts),
      .eq_sup_sts (eq_sup_sts),
      .cfe_sup_sts(cfe_sup_sts),
      .cpe_sup_sts(cpe_sup_sts),
      .fsy_sup_sts(fsy_sup_sts),
      .llr_sup_sts(llr_sup_sts),
      .sup_csr_sts(sup_csr_sts),
      .ain_csr_valid(ain_csr_valid),
      .ain_csr_beat(ain_csr_beat),
      .ddc_csr_valid(ddc_csr_valid),
      .ddc_csr_beat(ddc_csr_beat),
      .pol_csr_valid(pol_csr_valid),
      .pol_csr_beat(pol_csr_beat),
      .tr_csr_valid(tr_csr_valid),
      .tr_csr_beat(tr_csr_beat),
      .cpe_csr_valid(cpe_csr_valid),
      .cpe_csr_beat(cpe_csr_beat),
      .csr_eq_tap(`CSR_TB_OUT(csr_eq_tap)),
      .eq_csr_tap(eq_csr_tap),
      .sup_csr_eq_flush(tap_flush)
  );

  // outputs known from the first reset release on, which a netlist run from X must show, tested
  // by reduction because $isunknown of a concatenation is wrong in Icarus
  bit reset_released = 1'b0;
  int unknown_clocks = 0;

  always @(negedge clk) begin
    if (rst_n) reset_released = 1'b1;
    if (reset_released && (^{prdata, pready, pslverr, irq, csr_all_cfg, csr_eq_tap}) === 1'bx) begin
      if (unknown_clocks < 8) begin
        $display("FAIL: unknown output at clock %0d: prdata %h pready %b pslverr %b irq %b", tb_clock,
                 prdata, pready, pslverr, irq);
      end
      unknown_clocks++;
    end
  end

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
    check((^{rdata, err}) !== 1'bx, $sformatf("known answer at 0x%04x", addr[15:0]));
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
    if (!expect_err && addr < REG_SPACE && rw_reg[addr]) begin
      pend[addr] = ((pend[addr] & ~byte_mask(strb)) | (data & byte_mask(strb))) & mask[addr];
    end
  endtask

  task automatic reg_read(input int unsigned addr, output logic [31:0] rdata, input bit expect_err);
    logic err;
    int   waits;
    apb(1'b0, addr, '0, '0, rdata, err, waits);
    check(err == expect_err, $sformatf("read 0x%04x error %0d", addr, err));
    if (addr >= TAPS_BASE && addr < TAPS_BASE + 32'h100) begin
      check(waits == 1, $sformatf("tap window read 0x%04x took %0d wait states", addr, waits));
    end else begin
      check(waits == 0, $sformatf("read 0x%04x took %0d wait states", addr, waits));
    end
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
    if (addr >= CAPTURE_BASE) return 1'b1;
    if (addr >= TAPS_BASE && addr < TAPS_BASE + 32'h100) return 1'b1;
    for (int i = 0; i < reg_count(); i++) begin
      if (reg_offset(i) == int'(addr)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic nsy_cfg_t expected_cfg();
    nsy_cfg_t cfg;
    cfg = expect_cfg();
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
    sup_csr_sts.ev_reacq = 1'b0;
    sup_csr_sts.ev_reload = 1'b0;
    tr_sup_sts.slip = 1'b0;
    cpe_sup_sts.slip = 1'b0;
  endtask

  function automatic int class_of(input int unsigned addr);
    for (int i = 0; i < reg_count(); i++) begin
      if (reg_offset(i) == int'(addr)) return reg_class(i);
    end
    return -1;
  endfunction

  // the model's active copies of every tunable follow their pending copies
  task automatic apply_tunables();
    foreach (rw_list[k]) begin
      if (class_of(rw_list[k]) == class_tunable()) act[rw_list[k]] = pend[rw_list[k]];
    end
  endtask

  task automatic clocks(input int n);
    repeat (n) @(negedge clk);
  endtask

  // one capture, checked against the tap samples seen by the testbench
  task automatic run_capture(input int tap, input bit stream, input int pre, input int trigger_kind,
                             input int reads, inout int rows_total);
    logic [31:0] rdata;
    logic [31:0] ctrl;
    longint arm_clock;
    longint trigger_clock;
    int index_arm;
    int index_trigger;
    int pre_seen;
    int pre_used;
    int first;
    int start;
    int n;
    int i;
    int pending;
    bit half;
    logic [19:0] sample;
    logic [SMP_PER_BEAT*20-1:0] line;

    tap_sel = tap;
    tap_stream = stream;
    ctrl = 32'(tap) | (32'(stream) << 4) | (32'(trigger_kind == 1) << 8) | (32'(pre) << 16);
    reg_write(CAPTURE_CTRL, ctrl, 4'hF, 1'b0);
    reg_write(offset_command(), 32'h4, 4'h1, 1'b0);
    arm_clock = done_clock + 1;
    clocks(60 + $urandom_range(500));
    reg_read(CAPTURE_STATUS, rdata, 1'b0);
    check(rdata[1:0] == 2'd1, "capture armed");
    reg_read(CAPTURE_BASE + 4 * $urandom_range(8191), rdata, 1'b1);
    reg_write(CAPTURE_BASE + 4 * $urandom_range(8191), $urandom, 4'hF, 1'b1);

    if (trigger_kind == 1) begin
      @(negedge clk);
      sup_csr_sts.ev_fade_on = 1'b1;
      trigger_clock = tb_clock;
      @(negedge clk);
      sup_csr_sts.ev_fade_on = 1'b0;
    end else begin
      if (trigger_kind == 2) begin
        @(negedge clk);
        sup_csr_sts.ev_loss = 1'b1;
        @(negedge clk);
        sup_csr_sts.ev_loss = 1'b0;
        clocks(4);
        reg_read(CAPTURE_STATUS, rdata, 1'b0);
        check(rdata[1:0] == 2'd1, "a disabled loss trigger leaves the capture armed");
      end
      reg_write(offset_command(), 32'h8, 4'h1, 1'b0);
      trigger_clock = done_clock + 1;
    end

    n = 0;
    rdata = '0;
    while (rdata[1:0] != 2'd3 && n < 2000) begin
      reg_read(CAPTURE_STATUS, rdata, 1'b0);
      n++;
    end
    check(rdata[1:0] == 2'd3, "capture done");

    // symbol rows pair beats from the first one at or after the arm, and a
    // flush in the clock of a beat or before it drops an open half row
    half = 1'b0;
    if (tap == 4) begin
      tap_line.delete();
      tap_clock.delete();
      i = 0;
      pending = -1;
      while (symbol_clock[i] < arm_clock) i++;
      for (; i < symbol_half.size(); i++) begin
        if (pending >= 0 && symbol_clock[pending] < trigger_clock && symbol_clock[i] >= trigger_clock) begin
          half = 1'b1;
          foreach (flush_clock[f]) begin
            if (flush_clock[f] > symbol_clock[pending] && flush_clock[f] <= trigger_clock) half = 1'b0;
          end
        end
        if (pending >= 0) begin
          foreach (flush_clock[f]) begin
            if (flush_clock[f] > symbol_clock[pending] && flush_clock[f] <= symbol_clock[i]) pending = -1;
          end
        end
        if (pending < 0) begin
          pending = i;
        end else begin
          tap_line.push_back({symbol_half[i], symbol_half[pending]});
          tap_clock.push_back(symbol_clock[i]);
          pending = -1;
        end
      end
      if (half) triggers_on_half_row++;
    end
    check(rdata[2] == half, $sformatf("CAPTURE_STATUS.HALF %0d, expected %0d", rdata[2], half));

    index_arm = 0;
    while (tap_clock[index_arm] < arm_clock) index_arm++;
    index_trigger = index_arm;
    while (tap_clock[index_trigger] < trigger_clock) index_trigger++;
    pre_seen = index_trigger - index_arm;
    pre_used = (pre_seen < pre) ? pre_seen : pre;
    first = index_trigger - pre_used;
    start = ((rows_total + pre_seen - pre_used) % 512) * 16;
    rows_total += pre_seen + 512 - pre_used;
    check(rdata[28:16] == 13'(start), $sformatf(
          "capture start %0d, expected %0d", rdata[28:16], start));

    reg_read(offset_irq_status(), rdata, 1'b0);
    check(rdata[10], "capture done interrupt");
    reg_write(offset_irq_status(), 32'h400, 4'h2, 1'b0);

    for (int r = 0; r < reads; r++) begin
      i = (reads >= 8192) ? r : $urandom_range(8191);
      line = tap_line[first+i/16];
      sample = line[(i%16)*20+:20];
      read_expect(CAPTURE_BASE + 4 * ((start + i) % 8192),
                  {{6{sample[19]}}, sample[19:10], {6{sample[9]}}, sample[9:0]},
                  $sformatf("capture sample %0d", i));
    end
  endtask

  task automatic model_reset();
    foreach (rw_list[k]) begin
      for (int i = 0; i < reg_count(); i++) begin
        if (reg_offset(i) == int'(rw_list[k])) begin
          pend[rw_list[k]] = reg_reset(i);
          act[rw_list[k]]  = reg_reset(i);
        end
      end
    end
  endtask

  task automatic retune();
    foreach (rw_list[k]) begin
      act[rw_list[k]] = pend[rw_list[k]];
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
      8: tr_sup_sts.slip = 1'b1;
      11: sup_csr_sts.ev_reload = 1'b1;
      default: sup_csr_sts.ev_reacq = 1'b1;
    endcase
    @(negedge clk);
    sup_csr_sts.ev_lock = 1'b0;
    sup_csr_sts.ev_loss = 1'b0;
    sup_csr_sts.ev_fade_on = 1'b0;
    sup_csr_sts.ev_fade_off = 1'b0;
    sup_csr_sts.ev_expire = 1'b0;
    sup_csr_sts.ev_timeout = 1'b0;
    sup_csr_sts.ev_stamp = 1'b0;
    sup_csr_sts.ev_reacq = 1'b0;
    sup_csr_sts.ev_reload = 1'b0;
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
    // Icarus takes no seed of the process stream, its own stream starts alike on every run
`ifndef NSY_CSR_ICARUS
    void'($urandom(32'h5eed_c5a1));
`endif
    irq_addr = offset_irq_status();
    cmd_addr = offset_command();

    for (int i = 0; i < reg_count(); i++) begin
      addr = reg_offset(i);
      if (reg_access(i) == access_rw()) begin
        pend[addr] = reg_reset(i);
        act[addr]  = reg_reset(i);
        mask[addr] = reg_mask(i);
        rw_reg[addr] = 1'b1;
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

    // tunables apply two clocks after the write while unlocked, mode registers wait for the retune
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
    clocks(2);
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
    @(negedge clk);
    check_cfg("two clocks after the retune pulse");
    @(negedge clk);
    check_cfg("three clocks after the retune pulse");
    retune();
    @(negedge clk);
    check_cfg("four clocks after the retune pulse");

    // a mode write completing in the second clock after the retune command, back to back
    // with it, waits for the next retune, and so does one completing a clock later
    begin
      int unsigned ncw_addr;
      logic [31:0] first_value;
      ncw_addr = 32'h0124;
      first_value = 32'h0000_0200;
      reg_write(ncw_addr, first_value, 4'hF, 1'b0);
      @(negedge clk);
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b1;
      paddr = 16'(cmd_addr);
      pwdata = 32'h1;
      pstrb = 4'h1;
      @(negedge clk);
      penable = 1'b1;
      @(negedge clk);
      penable = 1'b0;
      paddr   = 16'(ncw_addr);
      pwdata  = 32'h0000_0800;
      pstrb   = 4'hF;
      @(negedge clk);
      penable = 1'b1;
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
      retune();
      act[ncw_addr] = first_value;
      pend[ncw_addr] = 32'h0000_0800;
      reg_write(ncw_addr, 32'h0000_1000, 4'hF, 1'b0);
      repeat (4) @(negedge clk);
      check_cfg("mode writes right after a retune wait for the next one");
      read_expect(ncw_addr, 32'h0000_1000, "the later mode write is pending");
    end

    // tunables wait for a frame start while the flywheel is locked
    @(negedge clk);
    fsy_sup_sts.locked = 1'b1;
    foreach (rw_list[k]) begin
      reg_write(rw_list[k], $urandom, 4'hF, 1'b0);
      if (class_of(rw_list[k]) == class_control()) act[rw_list[k]] = pend[rw_list[k]];
    end
    clocks(20);
    check_cfg("locked, before the frame start");
    @(negedge clk);
    fsy_sup_sts.frame_start = 1'b1;
    @(negedge clk);
    fsy_sup_sts.frame_start = 1'b0;
    apply_tunables();
    check_cfg("in the clock after the frame start");

    // a write completing in the clock of a frame start waits for the next one
    addr = 16'h0220;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = 16'(addr);
    pwdata = ~pend[addr];
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    fsy_sup_sts.frame_start = 1'b1;
    @(posedge clk);
    check(pready, "ready for the write at the frame start");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    fsy_sup_sts.frame_start = 1'b0;
    pend[addr] = ~pend[addr] & mask[addr];
    clocks(10);
    check_cfg("write in the frame start clock");
    read_expect(addr, pend[addr], "pending copy of a write in the frame start clock");
    @(negedge clk);
    fsy_sup_sts.frame_start = 1'b1;
    @(negedge clk);
    fsy_sup_sts.frame_start = 1'b0;
    apply_tunables();
    check_cfg("next frame start");

    // a frame start held for several clocks applies once, at its rise
    addr = 16'h0224;
    @(negedge clk);
    fsy_sup_sts.frame_start = 1'b1;
    reg_write(addr, ~pend[addr], 4'hF, 1'b0);
    clocks(3);
    fsy_sup_sts.frame_start = 1'b0;
    clocks(2);
    check_cfg("write during a held frame start");
    @(negedge clk);
    fsy_sup_sts.frame_start = 1'b1;
    @(negedge clk);
    fsy_sup_sts.frame_start = 1'b0;
    apply_tunables();
    check_cfg("rise after a held frame start");

    // unlocked, a tunable moves two clocks after the completing clock and a control one,
    // and reg_write returns in the clock after the completing clock
    fsy_sup_sts.locked = 1'b0;
    clocks(2);
    apply_tunables();
    check_cfg("unlocked");
    reg_write(addr, ~pend[addr], 4'hF, 1'b0);
    check_cfg("tunable one clock after the completing clock");
    @(negedge clk);
    act[addr] = pend[addr];
    check_cfg("tunable two clocks after the completing clock");
    reg_write(offset_irq_enable(), 32'h155, 4'hF, 1'b0);
    act[offset_irq_enable()] = pend[offset_irq_enable()];
    check_cfg("control one clock after the completing clock");

    // snapshot command is high in its own completing clock only
    reg_write(cmd_addr, 32'h2, 4'h2, 1'b0);
    check(snapshot_clock == -1, "snapshot without its strobe");
    reg_write(cmd_addr, 32'h2, 4'h1, 1'b0);
    check(snapshot_clock == done_clock, $sformatf(
          "snapshot in clock %0d, command completed in clock %0d", snapshot_clock, done_clock));
    check(!csr_all_cfg.stats_snapshot && !csr_all_cfg.retune, "snapshot longer than one clock");
    clocks(3);
    check(snapshot_clock == done_clock, "one snapshot pulse");
    check_cfg("after the snapshot");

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
    for (int b = 0; b < 10; b++) begin
      pulse_cause(b);
    end
    pulse_cause(11);
    read_expect(irq_addr, 32'hBFF, "every cause");
    check(!irq, "irq while disabled");
    reg_write(offset_irq_enable(), 32'hBFF, 4'hF, 1'b0);
    @(negedge clk);
    check(irq, "irq two clocks after enabling");
    reg_write(irq_addr, 32'h0000_0B0F, 4'h1, 1'b0);
    read_expect(irq_addr, 32'hBF0, "clear of the strobed byte");
    reg_write(irq_addr, 32'h0000_0BF0, 4'h3, 1'b0);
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
        if (ro_list[k] != offset_stamp_hi() && ro_list[k] != CAPTURE_STATUS &&
            ro_list[k] != TAP_STATUS) begin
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
    reg_write(irq_addr, 32'h3FF, 4'h3, 1'b0);
    fsy_sup_sts = '0;

    stamp_a = {$urandom, $urandom};
    stamp_b = {$urandom, $urandom};
    sup_csr_sts.stamp_time = stamp_a;
    read_expect(offset_stamp_lo(), stamp_a[31:0], "stamp low");
    sup_csr_sts.stamp_time = stamp_b;
    read_expect(offset_stamp_hi(), stamp_a[63:32], "stamp high held");
    read_expect(offset_stamp_lo(), stamp_b[31:0], "next stamp low");
    read_expect(offset_stamp_hi(), stamp_b[63:32], "next stamp high");

    // capture: every tap, software, fade and pre-trigger limits
    begin
      int rows_total;
      rows_total = 0;
      read_expect(CAPTURE_STATUS, 32'h0, "capture idle after reset");
      taps_on = 1'b1;
      run_capture(1, 1'b1, 100, 0, 8192, rows_total);
      run_capture(3, 1'b0, 0, 1, 400, rows_total);
      run_capture(0, 1'b1, 511, 2, 400, rows_total);
      run_capture(2, 1'b0, 37, 1, 400, rows_total);
      run_capture(4, 1'b1, 200, 0, 8192, rows_total);
      flush_noise = 1'b1;
      run_capture(4, 1'b0, 511, 1, 400, rows_total);
      run_capture(4, 1'b1, 20, 0, 400, rows_total);
      flush_noise = 1'b0;
      @(negedge clk);
      tap_flush = 1'b0;
      // the arm must also meet a symbol beat with a half row open, which the random beats give only at times.
      // The netlist keeps no capture block signals to count these on, so a netlist run leaves them out.
`ifndef NSY_CSR_NETLIST
      for (int extra = 0; extra < 40 && arms_on_half_row == 0; extra++) begin
        run_capture(4, 1'(extra), 300, 0, 400, rows_total);
      end
      check(arms_on_half_row > 0, "an arm met a symbol beat with a half row open");
      check(flushes_on_half_row > 0, "a flush met a half row open while capturing");
`endif
      check(triggers_on_half_row > 0, "a trigger fell inside a symbol row");

      // an arm at a reserved tap returns the capture to idle
      reg_write(CAPTURE_CTRL, 32'h5, 4'hF, 1'b0);
      reg_write(offset_command(), 32'h4, 4'h1, 1'b0);
      clocks(40);
      begin
        logic [31:0] rdata;
        reg_read(CAPTURE_STATUS, rdata, 1'b0);
        check(rdata[1:0] == 2'd0, "an arm at TAP 5 returns the capture to idle");
        reg_read(CAPTURE_BASE + 4 * $urandom_range(8191), rdata, 1'b0);
      end

      // a capture held at a reserved tap, then armed at a live one, starts with
      // the row of the arm clock
      taps_on = 1'b0;
      reg_write(CAPTURE_CTRL, 32'h1, 4'hF, 1'b0);
      reg_write(offset_command(), 32'h4, 4'h1, 1'b0);
      clocks(4);
      reg_write(CAPTURE_CTRL, 32'h7, 4'hF, 1'b0);
      clocks(4);
      begin
        logic [31:0] rdata;
        reg_read(CAPTURE_STATUS, rdata, 1'b0);
        check(rdata[1:0] == 2'd1, "a capture held at TAP 7 stays armed");
      end
      taps_on = 1'b1;
      run_capture(1, 1'b0, 511, 0, 400, rows_total);
      taps_on = 1'b0;
      reg_write(CAPTURE_BASE, 32'h1, 4'hF, 1'b1);
    end

    // tap window reads, the snapshot entry of the index, sign-extended
    for (int round = 0; round < 2; round++) begin
      tap_seed = $urandom;
      for (int unsigned n = 0; n < 32; n++) begin
        for (int rail = 0; rail < 2; rail++) begin
          logic [31:0] want;
          want = n < 28 ? 32'(signed'(tap_word(n, rail[0]))) : 32'h0;
          read_expect(TAPS_BASE + 8 * n + 4 * rail, want, "tap window read");
        end
      end
    end
    check(tap_write_clock.size() == 0 && tap_snap_clock.size() == 0 && tap_load_clock.size() == 0,
          "tap window reads raise no request");

    // tap window writes, one clock after the completing clock with rail, index and data
    for (int n = 0; n < 200; n++) begin
      int unsigned index;
      bit rail;
      logic [31:0] data;
      logic [3:0] strb;
      bit good;
      index = $urandom_range(31);
      rail = 1'($urandom);
      data = $urandom;
      strb = 4'($urandom);
      good = &strb[2:0];
      reg_write(TAPS_BASE + 8 * index + 4 * rail, data, strb, !good);
      @(negedge clk);
      if (good) begin
        check(tap_write_clock.size() == 1, $sformatf("tap write %0d raised %0d write requests", n,
                                                     tap_write_clock.size()));
        if (tap_write_clock.size() == 1) begin
          eq_tap_req_t request;
          request = tap_write_request[0];
          check(tap_write_clock[0] == done_clock + 1, "tap write request in the clock after completion");
          check(request.write == (rail ? 2'b10 : 2'b01) && request.index == 5'(index) &&
                request.data_re == data[EQ_TAP_W-1:0] && request.data_im == data[EQ_TAP_W-1:0] &&
                !request.snap && !request.load,
                $sformatf("tap write request for index %0d rail %0d data 0x%08x", index, rail, data));
        end
      end else begin
        check(tap_write_clock.size() == 0, "a tap write without pstrb[2:0] raises no request");
      end
      tap_write_clock.delete();
      tap_write_request.delete();
    end

    // snapshot and load commands, one clock after the completing clock
    reg_write(offset_command(), 32'h10, 4'h1, 1'b0);
    @(negedge clk);
    check(tap_snap_clock.size() == 1 && tap_snap_clock[0] == done_clock + 1 && tap_load_clock.size() == 0,
          "TAP_SNAP pulses once in the clock after completion");
    tap_snap_clock.delete();
    reg_write(offset_command(), 32'h20, 4'h1, 1'b0);
    @(negedge clk);
    check(tap_load_clock.size() == 1 && tap_load_clock[0] == done_clock + 1 && tap_snap_clock.size() == 0,
          "TAP_LOAD pulses once in the clock after completion");
    tap_load_clock.delete();
    reg_write(offset_command(), 32'h30, 4'h2, 1'b0);
    @(negedge clk);
    check(tap_load_clock.size() == 0 && tap_snap_clock.size() == 0, "tap commands need pstrb[0]");

    // load pending, from the request itself and then from nsy_eq
    read_expect(TAP_STATUS, 32'h0, "no load pending");
    tap_pending = 1'b1;
    read_expect(TAP_STATUS, 32'h1, "load pending from nsy_eq");
    tap_pending = 1'b0;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = 16'(offset_command());
    pwdata = 32'h20;
    pstrb = 4'h1;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = 16'(TAP_STATUS);
    pstrb   = 4'h0;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    check(pready && prdata == 32'h1, "LOAD_PENDING in a read set up in the clock of the load request");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    read_expect(TAP_STATUS, 32'h0, "LOAD_PENDING follows nsy_eq after the request");
    tap_load_clock.delete();

    // staging writes fail while a load is pending
    tap_pending = 1'b1;
    reg_write(TAPS_BASE + 8, 32'h0000_1234, 4'hF, 1'b1);
    @(negedge clk);
    check(tap_write_clock.size() == 0, "a tap write while a load is pending raises no request");
    tap_pending = 1'b0;

    // a flush meeting a pending load sets LOAD_DROPPED until the next load request
    tap_pending = 1'b1;
    @(negedge clk);
    tap_flush = 1'b1;
    @(negedge clk);
    tap_flush   = 1'b0;
    tap_pending = 1'b0;
    read_expect(TAP_STATUS, 32'h2, "LOAD_DROPPED after a flush met a pending load");
    reg_write(offset_command(), 32'h20, 4'h1, 1'b0);
    read_expect(TAP_STATUS, 32'h0, "LOAD_DROPPED cleared by the next load request");

    // a load request in a flush clock is dropped and never reads as pending
    tap_flush = 1'b1;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = 16'(offset_command());
    pwdata = 32'h20;
    pstrb = 4'h1;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = 16'(TAP_STATUS);
    pstrb   = 4'h0;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    check(pready && prdata == 32'h0, "LOAD_PENDING stays low for a load request in a flush clock");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    tap_flush = 1'b0;
    read_expect(TAP_STATUS, 32'h2, "LOAD_DROPPED after a load request in a flush clock");
    tap_load_clock.delete();

    // -2^23 is taken as -(2^23 - 1), and the window ends at 0x10FF
    for (int k = 0; k < 2; k++) begin
      logic [31:0] data;
      eq_tap_req_t request;
      data = k == 0 ? 32'h0080_0000 : 32'hFF80_0000;
      reg_write(TAPS_BASE + 4, data, 4'hF, 1'b0);
      @(negedge clk);
      request = tap_write_request.size() > 0 ? tap_write_request[0] : '0;
      check(tap_write_request.size() == 1 && request.data_im == 24'h80_0001,
            $sformatf("tap write of 0x%08x saturates to -(2^23 - 1)", data));
      tap_write_clock.delete();
      tap_write_request.delete();
    end
    reg_write(TAPS_BASE + 32'hFC, 32'h1, 4'hF, 1'b0);
    reg_write(TAPS_BASE + 32'h100, 32'h1, 4'hF, 1'b1);
    tap_write_clock.delete();
    tap_write_request.delete();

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

    // reset in the access phase of a tap window read, the index is taken again after reset
    tap_seed = $urandom;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 16'(TAPS_BASE + 8 * 5);
    @(negedge clk);
    penable = 1'b1;
    rst_n   = 1'b0;
    @(posedge clk);
    check(!pready, "ready in reset during a tap read");
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    check(!pready, "wait state after reset in a tap read");
    @(posedge clk);
    check(!pready, "tap read wait state after reset");
    @(posedge clk);
    check(pready && prdata == 32'(signed'(tap_word(5, 1'b0))), "tap read completes after reset with its index");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;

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
    check(unknown_clocks == 0, $sformatf("outputs unknown in %0d clocks after reset", unknown_clocks));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "csr test failed");
    end
    $finish;
  end

endmodule
