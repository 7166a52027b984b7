// Register upsets through VPI

#include <cstdint>
#include <cstdio>
#include <set>
#include <string>
#include <vector>

#include "svdpi.h"
#include "vpi_user.h"

namespace {

struct Flop {
  vpiHandle handle;
  std::string name;
  int width;
  uint64_t first_bit;
};

std::vector<Flop> flops;
std::set<std::string> seen_scopes;
uint64_t total_bits = 0;

void add_flop(vpiHandle handle) {
  Flop flop;
  flop.handle = handle;
  flop.name = vpi_get_str(vpiFullName, handle);
  flop.width = vpi_get(vpiSize, handle);
  flop.first_bit = total_bits;
  if (flop.width <= 0) return;
  total_bits += static_cast<uint64_t>(flop.width);
  flops.push_back(flop);
}

// Collect the registers of a scope and of every scope below it. Only the
// variables that abx_fault.vlt makes public are visible, and each is a register.
void walk(vpiHandle scope) {
  const char* scope_name = vpi_get_str(vpiFullName, scope);
  if (!scope_name || !seen_scopes.insert(scope_name).second) return;

  if (vpiHandle it = vpi_iterate(vpiReg, scope)) {
    while (vpiHandle handle = vpi_scan(it)) {
      if (vpi_get(vpiType, handle) == vpiRegArray) {
        if (vpiHandle words = vpi_iterate(vpiReg, handle))
          while (vpiHandle word = vpi_scan(words)) add_flop(word);
      } else {
        add_flop(handle);
      }
    }
  }

  const int kinds[] = {vpiModule, vpiInternalScope};
  for (int kind : kinds)
    if (vpiHandle it = vpi_iterate(kind, scope))
      while (vpiHandle child = vpi_scan(it)) walk(child);
}

// Flip one bit of a vector value in place
void flip_value(s_vpi_value& value, int bit, std::vector<s_vpi_vecval>& storage, int width) {
  int words = (width + 31) / 32;
  storage.assign(value.value.vector, value.value.vector + words);
  storage[bit / 32].aval ^= 1u << (bit % 32);
  storage[bit / 32].bval = 0;
  value.value.vector = storage.data();
}

}  // namespace

extern "C" {

// Scan the scopes named in a space-separated list; returns the register bits found
long long abx_fault_scan(const char* roots) {
  flops.clear();
  seen_scopes.clear();
  total_bits = 0;
  std::string list(roots);
  size_t start = 0;
  while (start < list.size()) {
    size_t end = list.find(' ', start);
    if (end == std::string::npos) end = list.size();
    std::string root = list.substr(start, end - start);
    start = end + 1;
    if (root.empty()) continue;
    vpiHandle scope = vpi_handle_by_name(const_cast<PLI_BYTE8*>(root.c_str()), nullptr);
    if (!scope) {
      std::printf("fault: scope %s not found\n", root.c_str());
      return -1;
    }
    walk(scope);
  }
  return static_cast<long long>(total_bits);
}

int abx_fault_count() { return static_cast<int>(flops.size()); }

const char* abx_fault_name(int index) {
  if (index < 0 || index >= static_cast<int>(flops.size())) return "";
  return flops[index].name.c_str();
}

int abx_fault_width(int index) {
  if (index < 0 || index >= static_cast<int>(flops.size())) return 0;
  return flops[index].width;
}

// Register and bit of a global bit number
int abx_fault_locate(long long global_bit, int* bit) {
  int low = 0;
  int high = static_cast<int>(flops.size()) - 1;
  if (high < 0 || global_bit < 0 || static_cast<uint64_t>(global_bit) >= total_bits) return -1;
  while (low < high) {
    int middle = (low + high + 1) / 2;
    if (flops[middle].first_bit <= static_cast<uint64_t>(global_bit)) low = middle;
    else high = middle - 1;
  }
  *bit = static_cast<int>(global_bit - static_cast<long long>(flops[low].first_bit));
  return low;
}

// Read one bit of a register
int abx_fault_peek(int index, int bit) {
  if (index < 0 || index >= static_cast<int>(flops.size())) return -1;
  s_vpi_value value;
  value.format = vpiVectorVal;
  vpi_get_value(flops[index].handle, &value);
  return (value.value.vector[bit / 32].aval >> (bit % 32)) & 1;
}

// Invert one bit. Called between clock edges, the write is seen by the logic that
// reads the register before the next edge.
int abx_fault_flip(int index, int bit) {
  if (index < 0 || index >= static_cast<int>(flops.size())) return -1;
  Flop& flop = flops[index];
  if (bit < 0 || bit >= flop.width) return -1;
  s_vpi_value value;
  std::vector<s_vpi_vecval> storage;
  value.format = vpiVectorVal;
  vpi_get_value(flop.handle, &value);
  flip_value(value, bit, storage, flop.width);
  vpi_put_value(flop.handle, &value, nullptr, vpiNoDelay);
  return 0;
}

// Set one bit to a value, leaving the others as they are
int abx_fault_set(int index, int bit, int level) {
  if (index < 0 || index >= static_cast<int>(flops.size())) return -1;
  Flop& flop = flops[index];
  if (bit < 0 || bit >= flop.width) return -1;
  s_vpi_value value;
  std::vector<s_vpi_vecval> storage;
  value.format = vpiVectorVal;
  vpi_get_value(flop.handle, &value);
  if (((value.value.vector[bit / 32].aval >> (bit % 32)) & 1) == static_cast<unsigned>(level & 1))
    return 0;
  flip_value(value, bit, storage, flop.width);
  vpi_put_value(flop.handle, &value, nullptr, vpiNoDelay);
  return 0;
}
}
