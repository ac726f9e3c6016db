// Named cover points counted by the testbench
#pragma once

#include "common.h"

class Coverage {
 public:
  void hit(const std::string& name, u64 count = 1) { counts[name] += count; }
  u64 get(const std::string& name) const {
    auto found = counts.find(name);
    return found == counts.end() ? 0 : found->second;
  }
  void require(const std::string& name) { required.insert(name); }
  std::vector<std::string> missing() const {
    std::vector<std::string> out;
    for (auto& name : required)
      if (get(name) == 0) out.push_back(name);
    return out;
  }
  void print() const {
    printf("coverage summary\n");
    for (auto& entry : counts) printf("  %-40s %llu\n", entry.first.c_str(), (unsigned long long)entry.second);
    for (auto& name : missing()) printf("  %-40s NOT HIT\n", name.c_str());
  }

 private:
  std::map<std::string, u64> counts;
  std::set<std::string> required;
};
