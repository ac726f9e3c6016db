// Test table of the top-level testbench
#pragma once

#include "env.h"

const std::map<std::string, std::function<void(Env&)>>& test_table();
const std::map<std::string, std::function<void(Env&)>>& mirror_test_table();
const std::map<std::string, std::function<void(Env&)>>& mirror_mode_tests();
// Fills open at a mirroring abort (tests_fill_abort.cpp)
const std::map<std::string, std::function<void(Env&)>>& fill_abort_tests();

// Retry list, atomics and direct transfer (tests_features.cpp)
const std::map<std::string, std::function<void(Env&)>>& failover_tests();
const std::map<std::string, std::function<void(Env&)>>& soak_tests();

// Retry list, atomics and direct transfer (tests_features.cpp)
void add_feature_tests(std::map<std::string, std::function<void(Env&)>>& table);
