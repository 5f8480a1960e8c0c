// =============================================================================
// port_trace.cpp : cycle trace of every top-level port
// =============================================================================

#include "port_trace.h"

#include <unistd.h>

#include <cstring>

#include "Vprimrose_pka.h"
#include "tb_util.h"

namespace tb {

// Every member is read as its bytes, little-endian, which holds for the
// Verilator port types of one to four words and for the 128-bit data ports
template <typename T>
void PortTrace::add(const char* name, const T& member) {
  Port port{name, reinterpret_cast<const uint8_t*>(&member), sizeof member, last_.size()};
  ports_.push_back(port);
  last_.resize(last_.size() + sizeof member);
}

PortTrace::PortTrace(const std::string& path, Vprimrose_pka& dut) {
  // Clock and reset
  add("clk_i", dut.clk_i);
  add("rst_ni", dut.rst_ni);

  // AXI4-Lite register port
  add("s_axil_awvalid", dut.s_axil_awvalid);
  add("s_axil_awready", dut.s_axil_awready);
  add("s_axil_awaddr", dut.s_axil_awaddr);
  add("s_axil_awprot", dut.s_axil_awprot);
  add("s_axil_wvalid", dut.s_axil_wvalid);
  add("s_axil_wready", dut.s_axil_wready);
  add("s_axil_wdata", dut.s_axil_wdata);
  add("s_axil_wstrb", dut.s_axil_wstrb);
  add("s_axil_bvalid", dut.s_axil_bvalid);
  add("s_axil_bready", dut.s_axil_bready);
  add("s_axil_bresp", dut.s_axil_bresp);
  add("s_axil_arvalid", dut.s_axil_arvalid);
  add("s_axil_arready", dut.s_axil_arready);
  add("s_axil_araddr", dut.s_axil_araddr);
  add("s_axil_arprot", dut.s_axil_arprot);
  add("s_axil_rvalid", dut.s_axil_rvalid);
  add("s_axil_rready", dut.s_axil_rready);
  add("s_axil_rdata", dut.s_axil_rdata);
  add("s_axil_rresp", dut.s_axil_rresp);

  // AXI4 manager
  add("m_axi_awvalid", dut.m_axi_awvalid);
  add("m_axi_awready", dut.m_axi_awready);
  add("m_axi_awid", dut.m_axi_awid);
  add("m_axi_awaddr", dut.m_axi_awaddr);
  add("m_axi_awlen", dut.m_axi_awlen);
  add("m_axi_awsize", dut.m_axi_awsize);
  add("m_axi_awburst", dut.m_axi_awburst);
  add("m_axi_awcache", dut.m_axi_awcache);
  add("m_axi_awprot", dut.m_axi_awprot);
  add("m_axi_wvalid", dut.m_axi_wvalid);
  add("m_axi_wready", dut.m_axi_wready);
  add("m_axi_wdata", dut.m_axi_wdata);
  add("m_axi_wstrb", dut.m_axi_wstrb);
  add("m_axi_wlast", dut.m_axi_wlast);
  add("m_axi_bvalid", dut.m_axi_bvalid);
  add("m_axi_bready", dut.m_axi_bready);
  add("m_axi_bid", dut.m_axi_bid);
  add("m_axi_bresp", dut.m_axi_bresp);
  add("m_axi_arvalid", dut.m_axi_arvalid);
  add("m_axi_arready", dut.m_axi_arready);
  add("m_axi_arid", dut.m_axi_arid);
  add("m_axi_araddr", dut.m_axi_araddr);
  add("m_axi_arlen", dut.m_axi_arlen);
  add("m_axi_arsize", dut.m_axi_arsize);
  add("m_axi_arburst", dut.m_axi_arburst);
  add("m_axi_arcache", dut.m_axi_arcache);
  add("m_axi_arprot", dut.m_axi_arprot);
  add("m_axi_rvalid", dut.m_axi_rvalid);
  add("m_axi_rready", dut.m_axi_rready);
  add("m_axi_rid", dut.m_axi_rid);
  add("m_axi_rdata", dut.m_axi_rdata);
  add("m_axi_rresp", dut.m_axi_rresp);
  add("m_axi_rlast", dut.m_axi_rlast);

  // Key-load port
  add("key_valid_i", dut.key_valid_i);
  add("key_ready_o", dut.key_ready_o);
  add("key_data_i", dut.key_data_i);
  add("key_slot_i", dut.key_slot_i);
  add("key_last_i", dut.key_last_i);

  // Entropy port
  add("ent_valid_i", dut.ent_valid_i);
  add("ent_ready_o", dut.ent_ready_o);
  add("ent_data_i", dut.ent_data_i);
  add("ent_health_fail_i", dut.ent_health_fail_i);

  // Interrupts
  add("irq_ring_o", dut.irq_ring_o);
  add("irq_error_o", dut.irq_error_o);

  file_ = std::fopen(path.c_str(), "w");
  TB_CHECK(file_, "port trace %s cannot be written", path.c_str());
  std::setvbuf(file_, nullptr, _IOFBF, 1 << 20);
  owner_ = getpid();
  for (size_t i = 0; i < ports_.size(); ++i) {
    std::fprintf(file_, "port %zu %s\n", i, ports_[i].name);
  }
}

PortTrace::~PortTrace() {
  if (file_ && getpid() == owner_) std::fclose(file_);
}

// A child forked by the test shares the file but writes nothing to it, and
// leaves with _exit, so the parent's buffer is not flushed twice
void PortTrace::sample(uint64_t cycle) {
  if (!file_ || getpid() != owner_) return;
  static const char kDigits[] = "0123456789abcdef";
  line_.clear();
  for (size_t i = 0; i < ports_.size(); ++i) {
    const Port& port = ports_[i];
    uint8_t* last = &last_[port.offset];
    if (!first_ && std::memcmp(last, port.data, port.bytes) == 0) continue;
    std::memcpy(last, port.data, port.bytes);
    line_ += ' ';
    line_ += std::to_string(i);
    line_ += '=';
    size_t top = port.bytes;
    while (top > 1 && last[top - 1] == 0) --top;
    bool leading = true;
    for (size_t byte = top; byte-- > 0;) {
      for (int shift = 4; shift >= 0; shift -= 4) {
        unsigned digit = (last[byte] >> shift) & 15u;
        if (leading && digit == 0 && !(byte == 0 && shift == 0)) continue;
        leading = false;
        line_ += kDigits[digit];
      }
    }
  }
  first_ = false;
  if (!line_.empty()) std::fprintf(file_, "%llu%s\n", (unsigned long long)cycle, line_.c_str());
}

void PortTrace::finish(uint64_t cycle) {
  if (!file_ || getpid() != owner_) return;
  std::fprintf(file_, "end %llu\n", (unsigned long long)cycle);
  std::fclose(file_);
  file_ = nullptr;
}

}  // namespace tb
