#pragma once

#include <functional>
#include <map>
#include <string>

#include "bench.h"

namespace tb {

using TestBody = std::function<void(Bench&)>;

std::map<std::string, TestBody>& registry();

struct Registrar {
  Registrar(const char* name, TestBody body) { registry()[name] = std::move(body); }
};

#define TB_TEST(name)                                      \
  static void test_##name(::tb::Bench& bench);             \
  static ::tb::Registrar registrar_##name(#name, test_##name); \
  static void test_##name(::tb::Bench& bench)

}  // namespace tb
