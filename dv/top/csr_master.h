// ============================================================================
// csr_master.h : AXI4-Lite register driver with random delays
// ============================================================================
#pragma once

#include <cstdint>
#include <deque>
#include <functional>

#include "tb_common.h"

struct CsrPins {
  bool awready = false, wready = false;
  bool bvalid = false;
  uint32_t bresp = 0;
  bool arready = false;
  bool rvalid = false;
  uint32_t rdata = 0, rresp = 0;
};

struct CsrDrive {
  bool awvalid = false;
  uint32_t awaddr = 0;
  bool wvalid = false;
  uint32_t wdata = 0, wstrb = 0;
  bool bready = false;
  bool arvalid = false;
  uint32_t araddr = 0;
  bool rready = false;
};

class CsrMaster {
public:
  using Done = std::function<void(uint32_t data, uint32_t resp)>;

  explicit CsrMaster(Random& random) : random(random) {}

  void write(uint32_t addr, uint32_t data, Done done = nullptr, uint32_t strb = 0xF) {
    ops.push_back(Op{true, addr, data, strb, std::move(done)});
  }
  void read(uint32_t addr, Done done) { ops.push_back(Op{false, addr, 0, 0, std::move(done)}); }

  // Read that must return the given value under the mask with OKAY, and
  // leaves the value read in seen when given
  void expect(uint32_t addr, uint32_t value, uint32_t mask, const char* what, uint32_t* seen = nullptr) {
    read(addr, [=](uint32_t data, uint32_t resp) {
      if (seen) *seen = data;
      if (resp != 0 || ((data ^ value) & mask))
        TB_ERROR("CSR %s (0x%03x): read 0x%08x resp %u, expected 0x%08x under mask 0x%08x", what, addr, data, resp,
                 value, mask);
    });
  }

  bool idle() const { return ops.empty() && !active; }
  void reset() {
    ops.clear();
    active = false;
    out = CsrDrive();
    immediate = true;
  }

  // Drives the next operation with no delay, so it can land in the first cycle after reset.
  bool immediate = true;

  void drive(CsrDrive& pins);
  bool sample(const CsrPins& pins);  // true when an access completed

private:
  struct Op {
    bool is_write;
    uint32_t addr, data, strb;
    Done done;
  };

  Random& random;
  std::deque<Op> ops;
  Op op{};
  bool active = false;
  bool address_done = false, data_done = false;
  uint32_t address_wait = 0, data_wait = 0, response_wait = 0;
  CsrDrive out;
  CsrPins last;
  bool last_taken = false;
};
