// Test tables and shared helpers of the top-level testbench
#pragma once

#include <set>
#include <string>
#include <vector>

#include "env.h"

const std::map<std::string, std::function<void(Env&)>>& test_table();
const std::map<std::string, std::function<void(Env&)>>& mirror_test_table();
const std::map<std::string, std::function<void(Env&)>>& mirror_mode_tests();
// Fills open at a mirroring abort (tests_fill_abort.cpp)
const std::map<std::string, std::function<void(Env&)>>& fill_abort_tests();

// Failover (tests_failover.cpp) and soaks across mode changes (tests_soak.cpp)
const std::map<std::string, std::function<void(Env&)>>& failover_tests();
const std::map<std::string, std::function<void(Env&)>>& soak_tests();

// Poison, reservation timeout and reset release (tests_errors.cpp)
const std::map<std::string, std::function<void(Env&)>>& error_tests();

// Write order of one line at the home (tests_order.cpp)
const std::map<std::string, std::function<void(Env&)>>& order_tests();

// Answers from an agent that the home did not snoop, grant or pull from (tests_answers.cpp)
const std::map<std::string, std::function<void(Env&)>>& answer_tests();

// An owner's writeback and an ack for one tracker snoop (tests_second_answer.cpp)
const std::map<std::string, std::function<void(Env&)>>& second_answer_tests();
// Second answers of an SF eviction's owner (tests_second_answer_evict.cpp)
void test_second_answer_evict(Env& env);
void test_second_answer_evict_sweep(Env& env);

// Beat order of DAT in per sender around dropped and refused beats (tests_beat_order.cpp)
void add_beat_order_tests(std::map<std::string, std::function<void(Env&)>>& table);

// An owner's writeback ended by a beat 1 of another message, then acked (tests_ended_wb.cpp)
void add_ended_wb_tests(std::map<std::string, std::function<void(Env&)>>& table);

// An eviction owner's InvWB ended after beat 0 by a stray beat 1, and two entries open at once
// (tests_ended_wb_evict.cpp)
void add_ended_evict_tests(std::map<std::string, std::function<void(Env&)>>& table);

// Seeded rounds of an owner that breaks the rules around its writeback (tests_ended_wb_random.cpp)
void add_ended_wb_random_tests(std::map<std::string, std::function<void(Env&)>>& table);

// Mirror copies of one home's lines against the model, all but the exempt lines, after the
// traffic has drained. A settled line must not be exempt. Returns the number checked.
int check_mirror_region(Env& env, int home, const std::set<u64>& exempt, const std::string& when,
                        const std::vector<u64>& settled);

// Waits of a slice's DAT input for a credit, as the fabric saw them: prints the longest stretch, the
// one still running and the total, and returns the longest (tests_mirror.cpp)
u64 report_dat_refusal(Env& env, int slice, const std::string& when);

// Retry list, atomics and direct transfer (tests_features.cpp)
void add_feature_tests(std::map<std::string, std::function<void(Env&)>>& table);

// Shared helpers (tests_common.cpp)
void expect(bool condition, const std::string& what);
Agent& agent(Env& env, int id);
void issue(Env& env, int id, int op, u64 line, int offset = 0, u64 value = 0, u64 mask = 0);
void settle(Env& env, u64 limit = 20000);
// Until the agent has no request open and nothing left to send
void wait_agent(Env& env, int id, u64 limit = 20000);
// Until every generating agent has used up its operations
void wait_random(Env& env);
// Steps until the condition holds, false when the limit passed first
bool wait_for(Env& env, const std::function<bool()>& done, u64 limit);
void expect_state(Env& env, int id, u64 line, int wanted);
// Header fields of a flit by its channel (src_of and tgt_of of REQ, RSP and DAT only)
int opcode_of(int channel, const Flit& flit);
u64 line_of(int channel, const Flit& flit);
int src_of(int channel, const Flit& flit);
int tgt_of(int channel, const Flit& flit);

bool bit_of(u32 word, int bit);
int node_of(int slice);
int partner_of(int slice);
std::string slice_name(int slice);
std::string hex(u64 value);
u32 err_count(Env& env, int slice, int code);

// A line of a slice's range that no test or pool has used
u64 fresh_line(Env& env, int slice);
void pool_to_slice(Env& env, int slice);
// The environment's mirrored-bit and record-order checks assume a steady mode
void steady_checks(Env& env, bool on);
