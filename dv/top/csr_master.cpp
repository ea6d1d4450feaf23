// ============================================================================
// csr_master.cpp : AXI4-Lite register driver with random delays
// ============================================================================
#include "csr_master.h"

void CsrMaster::drive(CsrDrive& pins) {
  if (!active && !ops.empty()) {
    op = std::move(ops.front());
    ops.pop_front();
    active = true;
    address_done = data_done = false;
    address_wait = immediate ? 0 : random.range(0, 3);
    data_wait = immediate ? 0 : random.range(0, 3);
    immediate = false;
  }

  out = CsrDrive();
  if (active) {
    bool address_up = !address_done && address_wait == 0;
    bool data_up = op.is_write && !data_done && data_wait == 0;
    if (!address_done && address_wait) address_wait--;
    if (op.is_write && !data_done && data_wait) data_wait--;
    if (op.is_write) {
      out.awvalid = address_up;
      out.awaddr = op.addr;
      out.wvalid = data_up;
      out.wdata = op.data;
      out.wstrb = op.strb;
      out.bready = random.chance(0.6);
    } else {
      out.arvalid = address_up;
      out.araddr = op.addr;
      out.rready = random.chance(0.6);
    }
  }
  pins = out;
}

bool CsrMaster::sample(const CsrPins& pins) {
  // slave outputs hold until taken
  if (last.bvalid && !last_taken && (!pins.bvalid || pins.bresp != last.bresp))
    TB_ERROR("CSR B: response dropped or changed before BREADY");
  if (last.rvalid && !last_taken && (!pins.rvalid || pins.rdata != last.rdata || pins.rresp != last.rresp))
    TB_ERROR("CSR R: response dropped or changed before RREADY");

  bool taken = false;
  uint32_t data = 0, resp = 0;
  if (active && op.is_write) {
    if (out.awvalid && pins.awready) address_done = true;
    if (out.wvalid && pins.wready) data_done = true;
    if (pins.bvalid && !(address_done && data_done)) TB_ERROR("CSR B: response before address and data");
    if (out.bready && pins.bvalid) {
      taken = true;
      resp = pins.bresp;
    }
  } else if (active) {
    if (out.arvalid && pins.arready) address_done = true;
    if (pins.rvalid && !address_done) TB_ERROR("CSR R: data before the read address");
    if (out.rready && pins.rvalid) {
      taken = true;
      data = pins.rdata;
      resp = pins.rresp;
    }
  }
  if (!active && (pins.bvalid || pins.rvalid)) TB_ERROR("CSR: response with no access outstanding");
  if (active && op.is_write && pins.rvalid) TB_ERROR("CSR R: read data during a write");
  if (active && !op.is_write && pins.bvalid) TB_ERROR("CSR B: write response during a read");

  last = pins;
  last_taken = taken;
  if (taken) {
    active = false;
    Done done = std::move(op.done);
    if (done) done(data, resp);
  }
  return taken;
}
