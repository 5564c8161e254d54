// Top-level tests

#pragma once

#include <cstdlib>
#include <map>
#include <string>
#include <vector>

#include "tb_env.h"

namespace tb {

// Plusargs of the form +name=value
class Args {
 public:
  Args(int argc, char** argv) {
    for (int n = 1; n < argc; ++n) {
      const std::string arg = argv[n];
      if (arg.size() < 2 || arg[0] != '+') continue;
      const size_t equal = arg.find('=');
      if (equal == std::string::npos) values_[arg.substr(1)] = "1";
      else values_[arg.substr(1, equal - 1)] = arg.substr(equal + 1);
    }
  }
  std::string str(const std::string& name, const std::string& fallback) const {
    const auto found = values_.find(name);
    return found == values_.end() ? fallback : found->second;
  }
  int64_t num(const std::string& name, int64_t fallback) const {
    const auto found = values_.find(name);
    return found == values_.end() ? fallback : std::strtoll(found->second.c_str(), nullptr, 0);
  }
  double real(const std::string& name, double fallback) const {
    const auto found = values_.find(name);
    return found == values_.end() ? fallback : std::strtod(found->second.c_str(), nullptr);
  }

 private:
  std::map<std::string, std::string> values_;
};

struct TestEntry {
  const char* name;
  bool (*run)(Env& env, const Args& args);
};

const std::vector<TestEntry>& test_list();

}  // namespace tb
