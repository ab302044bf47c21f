#include <cstdio>
#include <memory>
#include <string>

#include "Vnsy_beats_probe.h"
#include "nsy_cmp_util.h"
#include "nsy_model_beats.h"
#include "nsy_tb_context.h"
#include "verilated.h"

using namespace nsy_model;

namespace {

template <class Port>
void fill_random(nsy_cmp::Random& random, Port& port, unsigned width) {
  for (unsigned index = 0; index < (width + 31) / 32; ++index) {
    const unsigned left = width - 32 * index;
    port[index] = static_cast<uint32_t>(random.bits(left >= 32 ? 32 : left));
  }
}

template <class T, class Port>
void check_beat(nsy_cmp::Tally& tally, Vnsy_beats_probe& probe, const Port& port, uint32_t& value,
                const char* name, int trial) {
  const T beat = from_port<T>(port);
  FieldList list;
  fields(list, "", beat);
  bool ok = true;
  for (std::size_t index = 0; index < list.size() && ok; ++index) {
    probe.sel = static_cast<uint8_t>(index);
    probe.eval();
    const uint32_t expected = static_cast<uint32_t>(list[index].second);
    if (value != expected) {
      tally.fail(std::string(name) + " trial " + std::to_string(trial) + " field " +
                 list[index].first + " model " + std::to_string(expected) + " rtl " +
                 std::to_string(value));
      ok = false;
    }
  }
  Port round{};
  to_port(beat, round);
  if (ok && !(round == port)) {
    tally.fail(std::string(name) + " trial " + std::to_string(trial) + " repack differs");
    ok = false;
  }
  if (ok) tally.pass();
}

template <class T>
uint64_t raw_of(const T& value) {
  uint64_t raw = 0;
  to_port(value, raw);
  return raw;
}

}  // namespace

int main(int argc, char** argv) {
  nsy_tb::keep_arguments(argc, argv);
  auto context = nsy_tb::make_context();
  auto probe = std::make_unique<Vnsy_beats_probe>(context.get());
  nsy_tb::check_initial_state(*probe, probe->smp, "smp");
  nsy_cmp::Tally tally;
  nsy_cmp::Random random(0x5eed0001);

  // struct widths
  probe->eval();
  const unsigned widths[11] = {SmpBeat::WIDTH,   T2Beat::WIDTH,      SymBeat::WIDTH,
                               FrmBeat::WIDTH,   LlrBeat::WIDTH,     Fade::WIDTH,
                               EqMap::WIDTH,     CfeEqPhase::WIDTH,  CpeEqPhase::WIDTH,
                               FsyCpeAmb::WIDTH, FsyCpeTiming::WIDTH};
  for (int index = 0; index < 11; ++index) {
    tally.check(probe->widths[index] == widths[index],
                "width " + std::to_string(index) + " model " + std::to_string(widths[index]) +
                    " rtl " + std::to_string(probe->widths[index]));
  }
  const uint32_t sides = SmpSide::WIDTH + (SymSide::WIDTH << 8) + (FrmSide::WIDTH << 16);
  tally.check(probe->widths[11] == sides, "sideband widths");

  // random words through both packings
  for (int trial = 0; trial < 200; ++trial) {
    fill_random(random, probe->smp, SmpBeat::WIDTH);
    fill_random(random, probe->t2, T2Beat::WIDTH);
    fill_random(random, probe->sym, SymBeat::WIDTH);
    fill_random(random, probe->frm, FrmBeat::WIDTH);
    fill_random(random, probe->llr, LlrBeat::WIDTH);
    check_beat<SmpBeat>(tally, *probe, probe->smp, probe->smp_value, "smp_beat_t", trial);
    check_beat<T2Beat>(tally, *probe, probe->t2, probe->t2_value, "t2_beat_t", trial);
    check_beat<SymBeat>(tally, *probe, probe->sym, probe->sym_value, "sym_beat_t", trial);
    check_beat<FrmBeat>(tally, *probe, probe->frm, probe->frm_value, "frm_beat_t", trial);
    check_beat<LlrBeat>(tally, *probe, probe->llr, probe->llr_value, "llr_beat_t", trial);

    const Fade fade = from_port<Fade>(uint64_t{random.bits(Fade::WIDTH)});
    const EqMap eq_map = from_port<EqMap>(static_cast<uint8_t>(random.bits(EqMap::WIDTH)));
    const CfeEqPhase cfe_phase = from_port<CfeEqPhase>(uint64_t{random.bits(CfeEqPhase::WIDTH)});
    const CpeEqPhase cpe_phase = from_port<CpeEqPhase>(uint64_t{random.bits(CpeEqPhase::WIDTH)});
    const FsyCpeAmb amb = from_port<FsyCpeAmb>(static_cast<uint8_t>(random.bits(FsyCpeAmb::WIDTH)));
    const FsyCpeTiming timing = from_port<FsyCpeTiming>(uint64_t{random.bits(FsyCpeTiming::WIDTH)});
    probe->fade = raw_of(fade);
    probe->eq_map = static_cast<uint8_t>(raw_of(eq_map));
    probe->cfe_phase = raw_of(cfe_phase);
    probe->cpe_phase = raw_of(cpe_phase);
    probe->amb = static_cast<uint8_t>(raw_of(amb));
    probe->timing = raw_of(timing);
    const uint32_t misc[20] = {
        fade.active,     fade.onset,         fade.ended,         fade.finish,     eq_map.valid,
        eq_map.swap,     eq_map.delay_x,     eq_map.delay_y,     cfe_phase.valid, cfe_phase.phase,
        cpe_phase.valid, cpe_phase.phase[0], cpe_phase.phase[1], amb.valid,       amb.quadrant[0],
        amb.quadrant[1], timing.locked,      timing.fnum,        timing.pos,      cfe_phase.step};
    bool ok = true;
    for (int index = 0; index < 20 && ok; ++index) {
      probe->sel = static_cast<uint8_t>(index);
      probe->eval();
      if (probe->misc_value != misc[index]) {
        tally.fail("side struct trial " + std::to_string(trial) + " field " +
                   std::to_string(index) + " model " + std::to_string(misc[index]) + " rtl " +
                   std::to_string(probe->misc_value));
        ok = false;
      }
    }
    if (ok) tally.pass();

    // fade window test near the onset and finish tags
    for (int probe_index = 0; probe_index < 8; ++probe_index) {
      uint16_t tag = static_cast<uint16_t>(random.bits(TAG_W));
      if (probe_index == 1) tag = fade.onset;
      if (probe_index == 2) tag = static_cast<uint16_t>(fade.onset - 1);
      if (probe_index == 3) tag = fade.finish;
      if (probe_index == 4) tag = static_cast<uint16_t>(fade.finish - 1);
      probe->tag = tag;
      probe->eval();
      tally.check(probe->in_fade == tag_in_fade(fade, tag),
                  "tag_in_fade trial " + std::to_string(trial) + " tag " + std::to_string(tag));
    }
  }

  probe->final();
  return tally.finish();
}
