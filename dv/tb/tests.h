// Top-level tests

#pragma once

#include <map>
#include <string>

#include "env.h"

namespace bza {

using TestFunction = void (*)(Env&);

// Every test known to the harness: the core table plus the tests that other
// files add through a TestRegistrar
const std::map<std::string, TestFunction>& test_table();

// Add a test from its own source file
struct TestRegistrar {
  TestRegistrar(const char* name, TestFunction function);
};

}  // namespace bza
