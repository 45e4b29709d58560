// =============================================================================
// tlm.h : transaction-level model, harness entry points
// =============================================================================

#ifndef LV_TLM_H
#define LV_TLM_H

#include <string>
#include <vector>

namespace lv {
namespace tlm {

bool                     failed();
std::string              message();
std::vector<std::string> report();

// Flush-avoided pulse the predication-table model expects in the cycle it
// stepped last, -1 while that model is not attached
int flush_avoid_last();

// False with a reason when the model was never attached or found a mismatch
bool check_end(std::string& reason);

// True once an observation module has attached the model
bool attached();

} // namespace tlm
} // namespace lv

#endif
