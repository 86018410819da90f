// =============================================================================
// crw_ram_fault_dpi.cpp : Fault state shared by all RAM models
// =============================================================================

// Each Verilator model, the top and every hierarchy block, has its own copy of
// the package variables, so the registry, the request queue and the census are
// kept here, once per process, behind the imports of crw_ram_fault_pkg.

#include <deque>
#include <map>
#include <string>
#include <vector>

namespace {

// =============================================================================
// Registry
// =============================================================================

struct Ram {
  std::string path;
  std::string kind;
  int slice;
  int depth;
  int width;
  int flips;
};

struct Request {
  int ram;
  int op;
  int row;
  int bits[4];
  int count;
};

struct Change {
  int ram;
  int row;
  int bit_index;
};

struct Read {
  int ram;
  int row;
  int bits;
  int fresh;
};

using Census = std::map<std::pair<std::string, int>, int>;

std::vector<Ram> rams;
std::deque<Request> requests;
std::vector<Change> changes;
Census census[3];
std::vector<Read> reads;
int served = 0;
int hold = 0;
int read_log = 0;

const Ram* ram_at(int index) {
  if (index < 0 || index >= static_cast<int>(rams.size())) return nullptr;
  return &rams[index];
}

}  // namespace

extern "C" {

// =============================================================================
// Registry
// =============================================================================

int crw_ram_register(const char* path, const char* kind, int slice, int depth, int width) {
  rams.push_back(Ram{path, kind, slice, depth, width, 0});
  return static_cast<int>(rams.size()) - 1;
}

int crw_ram_count() { return static_cast<int>(rams.size()); }

const char* crw_ram_path(int index) {
  const Ram* ram = ram_at(index);
  return ram ? ram->path.c_str() : "";
}

const char* crw_ram_kind(int index) {
  const Ram* ram = ram_at(index);
  return ram ? ram->kind.c_str() : "";
}

int crw_ram_slice(int index) {
  const Ram* ram = ram_at(index);
  return ram ? ram->slice : -1;
}

int crw_ram_depth(int index) {
  const Ram* ram = ram_at(index);
  return ram ? ram->depth : 0;
}

int crw_ram_width(int index) {
  const Ram* ram = ram_at(index);
  return ram ? ram->width : 0;
}

int crw_ram_flips(int index) {
  const Ram* ram = ram_at(index);
  return ram ? ram->flips : 0;
}

void crw_ram_flipped(int index) {
  if (ram_at(index)) rams[index].flips++;
}

// =============================================================================
// Requests
// =============================================================================

void crw_ram_request(int ram, int op, int row, int first, int second, int third, int fourth,
                     int count) {
  requests.push_back(Request{ram, op, row, {first, second, third, fourth}, count});
}

int crw_ram_pending() { return static_cast<int>(requests.size()); }

void crw_ram_drop_requests() { requests.clear(); }

// Takes the oldest request of one model out of the queue
int crw_ram_take(int ram, int* op, int* row, int* first, int* second, int* third, int* fourth,
                 int* count) {
  for (auto entry = requests.begin(); entry != requests.end(); ++entry) {
    if (entry->ram != ram) continue;
    *op = entry->op;
    *row = entry->row;
    *first = entry->bits[0];
    *second = entry->bits[1];
    *third = entry->bits[2];
    *fourth = entry->bits[3];
    *count = entry->count;
    requests.erase(entry);
    served++;
    return 1;
  }
  return 0;
}

int crw_ram_served() { return served; }

void crw_ram_add_change(int ram, int row, int bit_index) {
  changes.push_back(Change{ram, row, bit_index});
}

int crw_ram_changes() { return static_cast<int>(changes.size()); }

void crw_ram_change(int index, int* ram, int* row, int* bit_index) {
  const Change& change = changes.at(index);
  *ram = change.ram;
  *row = change.row;
  *bit_index = change.bit_index;
}

void crw_ram_clear_changes() { changes.clear(); }

// =============================================================================
// Random flips
// =============================================================================

void crw_ram_set_hold(int value) { hold = value; }

int crw_ram_hold() { return hold; }

// Event 0 is a flip, 1 a read of a row that holds one, 2 a flip withheld
void crw_ram_count_event(int event, const char* kind, int slice) {
  if (event >= 0 && event < 3) census[event][std::make_pair(std::string(kind), slice)]++;
}

int crw_ram_events(int event, const char* kind, int slice) {
  if (event < 0 || event >= 3) return 0;
  const auto found = census[event].find(std::make_pair(std::string(kind), slice));
  return found == census[event].end() ? 0 : found->second;
}

int crw_ram_kind_events(int event, const char* kind) {
  int total = 0;
  if (event < 0 || event >= 3) return 0;
  for (const auto& entry : census[event]) {
    if (entry.first.first == kind) total += entry.second;
  }
  return total;
}

// =============================================================================
// Reads of rows that hold a flip
// =============================================================================

void crw_ram_set_read_log(int value) {
  read_log = value;
  if (!value) reads.clear();
}

void crw_ram_note_read(int ram, int row, int bits, int fresh) {
  if (read_log) reads.push_back(Read{ram, row, bits, fresh});
}

int crw_ram_reads() { return static_cast<int>(reads.size()); }

void crw_ram_read(int index, int* ram, int* row, int* bits, int* fresh) {
  const Read& read = reads.at(index);
  *ram = read.ram;
  *row = read.row;
  *bits = read.bits;
  *fresh = read.fresh;
}

void crw_ram_clear_reads() { reads.clear(); }

}  // extern "C"
