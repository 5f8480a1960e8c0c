// =============================================================================
// port_trace.h : cycle trace of every top-level port
// =============================================================================

#ifndef PORT_TRACE_H
#define PORT_TRACE_H

#include <sys/types.h>

#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

class Vprimrose_pka;

namespace tb {

// Writes the value of every port of primrose_pka whenever it changes. The
// file holds one "port INDEX NAME" line per port, then one line per cycle
// in which a port changed, "CYCLE INDEX=HEX ...", starting with every port
// in the first sampled cycle, and "end CYCLE" when the harness is destroyed.
// A trace without its end line comes from a run that crashed.
class PortTrace {
 public:
  PortTrace(const std::string& path, Vprimrose_pka& dut);
  ~PortTrace();
  PortTrace(const PortTrace&) = delete;
  PortTrace& operator=(const PortTrace&) = delete;

  void sample(uint64_t cycle);
  void finish(uint64_t cycle);

 private:
  struct Port {
    const char* name;
    const uint8_t* data;
    size_t bytes;
    size_t offset;  // of its last value in last_
  };

  template <typename T>
  void add(const char* name, const T& member);

  std::vector<Port> ports_;
  std::vector<uint8_t> last_;
  std::string line_;
  FILE* file_ = nullptr;
  pid_t owner_ = 0;
  bool first_ = true;
};

}  // namespace tb

#endif  // PORT_TRACE_H
