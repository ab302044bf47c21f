#pragma once

#include <cstdint>
#include <functional>

// APB4 master on the top's pins, one transfer at a time
template <typename Top>
class ApbMaster {
 public:
  ApbMaster(Top& top, std::function<void()> tick) : top_(top), tick_(tick) {}

  void idle() {
    top_.psel = 0;
    top_.penable = 0;
    top_.pwrite = 0;
    top_.paddr = 0;
    top_.pwdata = 0;
    top_.pstrb = 0;
    top_.pprot = 0;
  }

  // returns false when the slave answers with pslverr, or never answers
  bool transfer(bool write, uint32_t addr, uint32_t& data, uint32_t strb = 0xF, int max_wait = 64,
                uint32_t prot = 0) {
    top_.psel = 1;
    top_.penable = 0;
    top_.pwrite = write;
    top_.paddr = addr;
    top_.pwdata = write ? data : 0;
    top_.pstrb = write ? strb : 0;
    top_.pprot = prot;
    tick_();
    top_.penable = 1;
    for (int wait = 0; wait < max_wait; ++wait) {
      top_.eval();
      if (top_.pready) {
        waits_ = wait;
        bool error = top_.pslverr;
        if (!write) data = top_.prdata;
        tick_();
        idle();
        timed_out_ = false;
        return !error;
      }
      tick_();
    }
    timed_out_ = true;
    idle();
    return false;
  }

  bool write(uint32_t addr, uint32_t data, uint32_t strb = 0xF) { return transfer(true, addr, data, strb); }
  bool read(uint32_t addr, uint32_t& data) { return transfer(false, addr, data); }
  bool timed_out() const { return timed_out_; }
  int waits() const { return waits_; }

 private:
  Top& top_;
  std::function<void()> tick_;
  bool timed_out_ = false;
  int waits_ = 0;
};
