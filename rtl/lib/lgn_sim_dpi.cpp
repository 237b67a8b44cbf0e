// Simulation state shared by every hierarchical block: the RAM bit-flip queue and the
// request for a state dump.
//
// It is kept in C rather than in a package, because hierarchical verilation gives each
// hierarchical block its own copy of every package.
#include <cstddef>
#include <vector>

namespace {

struct Flip {
    int ram_id;
    int row;
    int bit_index;
    long long queued_at;
};

std::vector<Flip> pending;
int dump_requested = 0;

}  // namespace

// FAULT INJECTION
extern "C" void lgn_fault_push(int ram_id, int row, int bit_index, long long queued_at) {
    pending.push_back(Flip{ram_id, row, bit_index, queued_at});
}

extern "C" int lgn_fault_count() { return static_cast<int>(pending.size()); }

// Remove the newest flip queued for ram_id before queued_before and return 1, or return 0
// when none is left
extern "C" int lgn_fault_take(int ram_id, long long queued_before, int* row, int* bit_index) {
    for (size_t index = pending.size(); index-- > 0;) {
        if (pending[index].ram_id == ram_id && pending[index].queued_at < queued_before) {
            *row = pending[index].row;
            *bit_index = pending[index].bit_index;
            pending.erase(pending.begin() + static_cast<std::ptrdiff_t>(index));
            return 1;
        }
    }
    return 0;
}

// STATE DUMP
extern "C" void lgn_dump_set(int value) { dump_requested = value; }

extern "C" int lgn_dump_requested() { return dump_requested; }
