// Test registry shared by the kite_jtag test binaries: each test registers a name
// and a function; main runs one named test per process, or lists them.
#pragma once
#include <cstdio>
#include <functional>
#include <map>
#include <string>

namespace jtag {

using TestFn = std::function<bool()>;
std::map<std::string, TestFn>& registry();

// Measured figure; a missed target fails the test.
bool figure(const char* name, double value, const char* unit, const char* target, bool pass);

}  // namespace jtag
