#pragma once

#include <cstdint>
#include <cstdio>
#include <string>

#include "Vnsy_top.h"
#include "Vnsy_top___024root.h"
#include "nsy_model_beats.h"
#include "nsy_model_csr.h"

#define CSR_PROBE(name) (top_.rootp->nsy_top__DOT__u_tb_csr_probe__DOT__##name)
#define TOP_PROBE(name) (top_.rootp->nsy_top__DOT__u_tb_probe__DOT__probe_##name)

// nsy_csr inside the block against the register model, clock by clock. The status
// sources, the capture tap beats and the nsy_eq side of the tap window come from the
// design, because they are inputs of nsy_csr.
class CsrWatch {
 public:
  explicit CsrWatch(Vnsy_top& top) : top_(top) {}

  // before the edge, with the inputs of the clock settled
  void cycle(uint64_t clock) {
    clock_ = clock;
    if (!TOP_PROBE(rst_sync_n)) {
      model_.reset();
      return;
    }

    nsy_model::ApbIn in;
    in.psel = top_.psel;
    in.penable = top_.penable;
    in.pwrite = top_.pwrite;
    in.paddr = top_.paddr;
    in.pwdata = top_.pwdata;
    in.pstrb = top_.pstrb;
    in.pprot = top_.pprot;

    for (unsigned index = 0; index < nsy_model::regs::SOURCE_COUNT; ++index) model_.set_source(index, source(index));
    nsy_model::CsrEqTapRsp rsp;
    rsp.load_pending = CSR_PROBE(probe_eq_load_pending);
    rsp.data_re = sign24(CSR_PROBE(probe_eq_data_re));
    rsp.data_im = sign24(CSR_PROBE(probe_eq_data_im));
    model_.set_eq_tap(rsp, CSR_PROBE(probe_eq_flush));
    set_taps();

    // outputs
    const nsy_model::ApbOut out = model_.outputs(in);
    check("pready", out.pready, top_.pready);
    check("pslverr", out.pslverr, top_.pslverr);
    if (out.known) check("prdata", out.prdata, top_.prdata);
    if (in.psel && in.penable && top_.pready && !in.pwrite) ++reads_;
    check("irq", model_.irq(), top_.irq);
    for (unsigned index = 0; index < nsy_model::regs::TARGET_COUNT; ++index)
      check(std::string("csr_all_cfg.") + nsy_model::regs::targets[index], model_.cfg(index), target(index));
    const nsy_model::CsrEqTapReq tap = model_.eq_tap();
    check("csr_eq_tap.snap", tap.snap, TOP_PROBE(eq_tap_snap));
    check("csr_eq_tap.load", tap.load, TOP_PROBE(eq_tap_load));
    check("csr_eq_tap.write", tap.write, TOP_PROBE(eq_tap_write));
    check("csr_eq_tap.index", tap.index, TOP_PROBE(eq_tap_index));
    if (tap.write != 0) {
      check("csr_eq_tap.data_re", static_cast<uint32_t>(tap.data_re) & 0xFFFFFFu, TOP_PROBE(eq_tap_data_re));
      check("csr_eq_tap.data_im", static_cast<uint32_t>(tap.data_im) & 0xFFFFFFu, TOP_PROBE(eq_tap_data_im));
    }

    model_.clock(in);
    ++clocks_;
  }

  const nsy_model::Csr& model() const { return model_; }
  uint64_t source(unsigned index) const {
    return uint64_t{CSR_PROBE(cmp_sources)[2 * index]} | uint64_t{CSR_PROBE(cmp_sources)[2 * index + 1]} << 32;
  }
  uint64_t target(unsigned index) const {
    return uint64_t{CSR_PROBE(cmp_targets)[2 * index]} | uint64_t{CSR_PROBE(cmp_targets)[2 * index + 1]} << 32;
  }
  long mismatches() const { return mismatches_; }
  long clocks() const { return clocks_; }
  long reads() const { return reads_; }

 private:
  static int32_t sign24(uint32_t value) { return static_cast<int32_t>(value << 8) >> 8; }

  template <class Beat>
  static nsy_model::TapBeat tap_beat(const Beat& beat) {
    nsy_model::TapBeat out;
    out.valid = true;
    for (unsigned sample = 0; sample < 16; ++sample) {
      out.x[sample] = {beat.x[sample].re, beat.x[sample].im};
      out.y[sample] = {beat.y[sample].re, beat.y[sample].im};
    }
    return out;
  }

  void set_taps() {
    nsy_model::TapBeat none;
    model_.set_tap(0, TOP_PROBE(ain_valid) ? tap_beat(nsy_model::from_port<nsy_model::SmpBeat>(TOP_PROBE(ain_beat))) : none);
    model_.set_tap(1, TOP_PROBE(ddc_valid) ? tap_beat(nsy_model::from_port<nsy_model::SmpBeat>(TOP_PROBE(ddc_beat))) : none);
    model_.set_tap(2, TOP_PROBE(pol_valid) ? tap_beat(nsy_model::from_port<nsy_model::SmpBeat>(TOP_PROBE(pol_beat))) : none);
    model_.set_tap(3, TOP_PROBE(tr_valid) ? tap_beat(nsy_model::from_port<nsy_model::T2Beat>(TOP_PROBE(tr_beat))) : none);
  }

  void check(const std::string& name, uint64_t expected, uint64_t seen) {
    if (expected == seen) return;
    if (mismatches_++ < 8)
      std::printf("FAIL: cycle %llu: %s is 0x%llx, register model 0x%llx\n", static_cast<unsigned long long>(clock_),
                  name.c_str(), static_cast<unsigned long long>(seen), static_cast<unsigned long long>(expected));
  }

  Vnsy_top& top_;
  nsy_model::Csr model_;
  uint64_t clock_ = 0;
  long mismatches_ = 0;
  long clocks_ = 0;
  long reads_ = 0;
};
