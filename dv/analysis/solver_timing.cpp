// Worst-case timing of the key-equation solver over every legal word sequence.
//
// A word's solver timing depends only on the words before it, so we search
// the solver state seen by each arriving record: both engines' cycles to
// done, the age bit and the t of every queued word. Each state has an edge
// for an idle cycle and one for a record of every t whose beats fit since
// the last record. The search visits every reachable state, which covers
// every sequence of codes and gaps. Detect-only, cut and uncorrectable words
// never reach the solver and only take input time, like a gap.

#include <algorithm>
#include <chrono>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <iostream>
#include <map>
#include <random>
#include <set>
#include <sstream>
#include <string>
#include <vector>

namespace {

// Full-size build
constexpr int kLanes = 32;
constexpr int kTMax = 15;
constexpr int kNMax = 544;
constexpr int kBMax = (kNMax + kLanes - 1) / kLanes;
constexpr int kEngines = 2;
constexpr int kQueueHold = 32;

// Timeline constants, read from the RTL's include file
struct Timeline {
  int syn_delay = -1;
  int solve_slack = -1;
  int queue_depth = -1;
  int slot_w = -1;
  int k_chien = 0;
  int slots = 0;
};

Timeline read_timeline(const std::string& path) {
  std::ifstream in(path);
  if (!in) {
    std::fprintf(stderr, "solver_timing: cannot read %s\n", path.c_str());
    std::exit(2);
  }
  std::map<std::string, int*> wanted;
  Timeline tl;
  wanted["SYN_DELAY"] = &tl.syn_delay;
  wanted["SOLVE_SLACK"] = &tl.solve_slack;
  wanted["SQ_DEPTH"] = &tl.queue_depth;
  wanted["SLOT_W"] = &tl.slot_w;
  std::string line;
  while (std::getline(in, line)) {
    std::istringstream words(line);
    std::string keyword, type, name, equals;
    int value;
    char semicolon;
    if (!(words >> keyword >> type >> name >> equals >> value >> semicolon)) continue;
    if (keyword != "localparam" || equals != "=" || semicolon != ';') continue;
    auto found = wanted.find(name);
    if (found != wanted.end()) *found->second = value;
  }
  for (auto& item : wanted) {
    if (*item.second < 0) {
      std::fprintf(stderr, "solver_timing: %s not found in %s\n", item.first.c_str(), path.c_str());
      std::exit(2);
    }
  }
  // Same sum as acf_defs.vh
  tl.k_chien = (kBMax - 1) + tl.syn_delay + (2 * kTMax + 1) + tl.solve_slack + 2;
  tl.slots = 1 << tl.slot_w;
  return tl;
}

Timeline g_tl;

// Solver state at the start of a cycle
struct Solver {
  int8_t remain[kEngines];  // -1 idle, else cycles until the done flag (0: up now)
  int8_t older;             // engine holding the older word (eng1_older)
  int8_t count;
  int8_t queue[kQueueHold];  // t of the queued words, head first
};

Solver idle_solver() {
  Solver s{};
  s.remain[0] = -1;
  s.remain[1] = -1;
  return s;
}

bool is_idle(const Solver& s) { return s.remain[0] < 0 && s.remain[1] < 0 && s.count == 0; }

struct Step {
  int released = -1;
  int loaded = -1;
  bool bypass = false;
  bool overflow = false;
};

// One clock cycle of acf_solver. The done engine is released (the older
// one when both are done), then the queue head, or the arriving record when
// the queue is empty, is loaded into the first free engine.
Step step(Solver& s, int arrival_t) {
  Step r;
  bool done0 = s.remain[0] == 0;
  bool done1 = s.remain[1] == 0;
  bool select1 = done1 && (!done0 || s.older == 1);
  bool release[kEngines] = {done0 && !select1, done1 && select1};
  bool free[kEngines];
  for (int e = 0; e < kEngines; e++) {
    free[e] = s.remain[e] < 0 || release[e];
    if (release[e]) r.released = e;
    if (release[e]) {
      s.remain[e] = -1;
    } else if (s.remain[e] > 0) {
      s.remain[e]--;
    }
  }

  // Issue
  if ((free[0] || free[1]) && (s.count > 0 || arrival_t > 0)) {
    int e = free[0] ? 0 : 1;
    int t;
    if (s.count > 0) {
      t = s.queue[0];
      std::copy(s.queue + 1, s.queue + s.count, s.queue);
      s.count--;
    } else {
      t = arrival_t;
      r.bypass = true;
    }
    s.remain[e] = static_cast<int8_t>(2 * t);
    s.older = static_cast<int8_t>(1 - e);
    r.loaded = e;
  }
  if (arrival_t > 0 && !r.bypass) {
    if (s.count >= g_tl.queue_depth) r.overflow = true;
    if (s.count < kQueueHold) s.queue[s.count++] = static_cast<int8_t>(arrival_t);
  }

  // The age bit only matters while both engines are busy
  if (s.remain[0] < 0 || s.remain[1] < 0) s.older = 0;
  if (s.count > 0 && (s.remain[0] < 0 || s.remain[1] < 0)) {
    std::fprintf(stderr, "solver_timing: queued word with an idle engine\n");
    std::exit(2);
  }
  return r;
}

// Load and write of a record arriving in this cycle, in cycles after the
// record. Later records cannot change them: issue is in order, and a younger
// word never takes the write port from an older one.
struct Outcome {
  int wait;
  int write;
};

Outcome outcome(Solver s, int t) {
  int in_queue = -1;
  int in_engine = -1;
  int load = -1;
  Step r = step(s, t);
  if (r.bypass) {
    in_engine = r.loaded;
    load = 0;
  } else {
    in_queue = s.count - 1;
  }
  for (int cycle = 1;; cycle++) {
    // Nothing changes until an engine is done
    int skip = 1 << 20;
    for (int e = 0; e < kEngines; e++) {
      if (s.remain[e] >= 0) skip = std::min<int>(skip, s.remain[e]);
    }
    if (skip > 0) {
      for (int e = 0; e < kEngines; e++) {
        if (s.remain[e] > 0) s.remain[e] = static_cast<int8_t>(s.remain[e] - skip);
      }
      cycle += skip;
    }
    int engine_before = in_engine;
    r = step(s, 0);
    if (engine_before >= 0 && r.released == engine_before) return Outcome{load, cycle + 1};
    if (in_queue >= 0 && r.loaded >= 0) {
      if (in_queue == 0) {
        in_engine = r.loaded;
        load = cycle;
      }
      in_queue--;
    }
  }
}

// Vertex key: engines, age bit, queue length and queue. The two engines
// are interchangeable (loads go to engine 0 only when both are free, and
// either choice times the same), so the key lists the engine nearer to done
// first.
struct Key {
  uint64_t high;
  uint64_t low;
  bool operator==(const Key& other) const { return high == other.high && low == other.low; }
};

Key pack(Solver s) {
  if (s.remain[0] > s.remain[1]) {
    std::swap(s.remain[0], s.remain[1]);
    s.older = static_cast<int8_t>(1 - s.older);
  }
  if (s.remain[0] < 0 || s.remain[0] == s.remain[1]) s.older = 0;
  Key k{0, 0};
  k.high = static_cast<uint64_t>(s.remain[0] + 1) | static_cast<uint64_t>(s.remain[1] + 1) << 6 |
           static_cast<uint64_t>(s.older) << 12 | static_cast<uint64_t>(s.count) << 13;
  for (int i = 0; i < s.count; i++) k.low |= static_cast<uint64_t>(s.queue[i]) << (4 * i);
  return k;
}

Solver unpack(const Key& k) {
  Solver s{};
  s.remain[0] = static_cast<int8_t>((k.high & 63) - 1);
  s.remain[1] = static_cast<int8_t>(((k.high >> 6) & 63) - 1);
  s.older = static_cast<int8_t>((k.high >> 12) & 1);
  s.count = static_cast<int8_t>((k.high >> 13) & 63);
  for (int i = 0; i < s.count; i++) s.queue[i] = static_cast<int8_t>((k.low >> (4 * i)) & 15);
  return s;
}

// Open-addressing set of vertices
class VertexSet {
 public:
  VertexSet() : table_(1u << 20, 0) {}

  // Index of the key, adding it when new
  uint32_t insert(const Key& k, bool* added) {
    if (keys_.size() * 2 >= table_.size()) grow();
    uint64_t mask = table_.size() - 1;
    for (uint64_t slot = hash(k) & mask;; slot = (slot + 1) & mask) {
      uint32_t entry = table_[slot];
      if (entry == 0) {
        keys_.push_back(k);
        table_[slot] = static_cast<uint32_t>(keys_.size());
        *added = true;
        return static_cast<uint32_t>(keys_.size() - 1);
      }
      if (keys_[entry - 1] == k) {
        *added = false;
        return entry - 1;
      }
    }
  }

  const Key& key(uint32_t index) const { return keys_[index]; }
  size_t size() const { return keys_.size(); }

 private:
  static uint64_t hash(const Key& k) {
    uint64_t h = k.high * 0x9E3779B97F4A7C15ull ^ k.low;
    h ^= h >> 29;
    h *= 0xBF58476D1CE4E5B9ull;
    h ^= h >> 32;
    return h;
  }

  void grow() {
    std::vector<uint32_t> bigger(table_.size() * 2, 0);
    uint64_t mask = bigger.size() - 1;
    for (uint32_t i = 0; i < keys_.size(); i++) {
      uint64_t slot = hash(keys_[i]) & mask;
      while (bigger[slot] != 0) slot = (slot + 1) & mask;
      bigger[slot] = i + 1;
    }
    table_.swap(bigger);
  }

  std::vector<uint32_t> table_;
  std::vector<Key> keys_;
};

// A record in a sequence: cycles since the previous record, t and beats
struct Arrival {
  int delta;
  int t;
  int beats;
};

// Worst case found, with the vertex and the record that give it
struct Worst {
  int value = -1;
  uint32_t vertex = 0;
  int t = 0;
  int beats = 0;
};

// How a state was reached with a given number of cycles since the last
// record. Each state keeps one of these for every time that number grew.
struct Reached {
  uint32_t from;
  uint32_t older;  // the state's previous entry
  uint8_t since;
  uint8_t label;  // 0: idle cycle, else t of the record
};

constexpr uint32_t kNone = 0xFFFFFFFFu;

struct Search {
  VertexSet vertices;
  std::vector<Reached> reached;
  std::vector<uint32_t> latest;  // newest entry of each state
  std::vector<uint8_t> since;    // most cycles since the last record, up to B_MAX
  std::vector<uint8_t> done;     // since at the last expansion, 0 when never
  Worst wait;
  Worst write;  // latest write, in cycles after V
  Worst queue;
  Worst overflow;
  std::vector<int> wait_by_t = std::vector<int>(kTMax + 1, -1);
  std::vector<int> write_by_t = std::vector<int>(kTMax + 1, -1);
  uint64_t expansions = 0;
  uint64_t records = 0;
  uint64_t misses = 0;
  uint64_t overflows = 0;
};

void note(Worst& w, int value, uint32_t vertex, int t, int beats) {
  if (value > w.value) {
    w.value = value;
    w.vertex = vertex;
    w.t = t;
    w.beats = beats;
  }
}

// A state reached longer after the last record allows every record that a
// shorter wait allows, with the same successors and a later-starting word,
// so for each state we keep only the longest wait. A state whose wait grows
// is expanded again for the records it newly allows.
void explore(Search& search) {
  std::vector<uint32_t> work;
  size_t head = 0;
  std::vector<uint8_t> listed;

  auto reach = [&](const Solver& next, int since, uint32_t from, int label) {
    bool added;
    uint32_t index = search.vertices.insert(pack(next), &added);
    if (added) {
      search.latest.push_back(kNone);
      search.since.push_back(0);
      search.done.push_back(0);
      listed.push_back(0);
    }
    if (since <= search.since[index]) return;
    search.since[index] = static_cast<uint8_t>(since);
    search.reached.push_back(
        Reached{from, search.latest[index], static_cast<uint8_t>(since), static_cast<uint8_t>(label)});
    search.latest[index] = static_cast<uint32_t>(search.reached.size() - 1);
    if (!listed[index]) {
      listed[index] = 1;
      work.push_back(index);
    }
  };

  reach(idle_solver(), kBMax, kNone, 0);
  int rec_offset = g_tl.syn_delay - 1;  // R = V + B - 1 + SYN_DELAY

  while (head < work.size()) {
    uint32_t index = work[head++];
    listed[index] = 0;
    search.expansions++;
    Solver s = unpack(search.vertices.key(index));
    int since = search.since[index];
    int old_since = search.done[index];
    search.done[index] = static_cast<uint8_t>(since);

    // Idle cycle
    Solver next = s;
    step(next, 0);
    reach(next, std::min(since + 1, kBMax), index, 0);

    // A record of every t whose beats fit since the last one. The word is
    // taken as long as the spacing allows, which puts V earliest. Records
    // seen at the last expansion only need their timing noted again.
    for (int t = 1; t <= kTMax && t + 1 <= since; t++) {
      int beats = since;
      search.records++;
      Outcome out = outcome(s, t);
      int write_v = out.write + beats + rec_offset;
      note(search.wait, out.wait, index, t, beats);
      note(search.write, write_v, index, t, beats);
      search.wait_by_t[t] = std::max(search.wait_by_t[t], out.wait);
      search.write_by_t[t] = std::max(search.write_by_t[t], write_v);
      if (write_v >= g_tl.k_chien) search.misses++;
      if (t + 1 <= old_since) continue;

      next = s;
      Step r = step(next, t);
      if (r.overflow) {
        search.overflows++;
        note(search.overflow, next.count, index, t, beats);
        continue;
      }
      note(search.queue, next.count, index, t, beats);
      reach(next, 1, index, t);
    }
  }
}

// Records from the idle state to the given vertex, then the final record.
// Going back, we take at each state the first way it was reached with
// enough cycles since the last record. That entry is older than the one we
// came from, so the walk ends at the idle state.
std::vector<Arrival> path_to(const Search& search, const Worst& w) {
  std::vector<int> labels;
  uint32_t vertex = w.vertex;
  int need = w.beats;
  while (vertex != kNone) {
    uint32_t pick = kNone;
    for (uint32_t e = search.latest[vertex]; e != kNone; e = search.reached[e].older) {
      if (search.reached[e].since >= need) pick = e;
    }
    const Reached& r = search.reached[pick];
    if (r.from == kNone) break;
    labels.push_back(r.label);
    need = r.label ? r.label + 1 : std::max(1, r.since - 1);
    vertex = r.from;
  }
  std::reverse(labels.begin(), labels.end());
  labels.push_back(w.t);

  std::vector<Arrival> out;
  int delta = kBMax;
  for (int label : labels) {
    if (label == 0) {
      delta++;
      continue;
    }
    out.push_back(Arrival{delta, label, 0});
    delta = 1;
  }

  // Beats: the final word is as long as its spacing allows; earlier words
  // keep the previous code where they can, to save code changes
  for (size_t i = 0; i < out.size(); i++) {
    int room = std::min(out[i].delta, kBMax);
    if (i + 1 == out.size()) {
      out[i].beats = w.beats;
    } else if (i > 0 && out[i].t == out[i - 1].t && out[i - 1].beats <= room) {
      out[i].beats = out[i - 1].beats;
    } else {
      out[i].beats = room;
    }
  }
  return out;
}

// Replay of records through the cycle model, from an idle solver
struct Record {
  long cycle;
  int t;
  int beats;
};

struct Replayed {
  std::vector<int> wait;
  std::vector<int> write_v;
  int peak_queue = 0;
  bool both_done = false;
  bool overflow = false;
};

Replayed replay(const std::vector<Record>& records) {
  Replayed out;
  Solver s = idle_solver();
  long now = 0;
  int rec_offset = g_tl.syn_delay - 1;
  auto tick = [&](int t) {
    if (s.remain[0] == 0 && s.remain[1] == 0) out.both_done = true;
    Step r = step(s, t);
    out.overflow = out.overflow || r.overflow;
    out.peak_queue = std::max<int>(out.peak_queue, s.count);
    now++;
  };
  for (const Record& rec : records) {
    while (now < rec.cycle) tick(0);
    Outcome o = outcome(s, rec.t);
    out.wait.push_back(o.wait);
    out.write_v.push_back(o.write + rec.beats + rec_offset);
    tick(rec.t);
  }
  while (!is_idle(s)) tick(0);
  return out;
}

std::vector<Record> records_of(const std::vector<Arrival>& arrivals) {
  std::vector<Record> out;
  long cycle = 0;
  for (size_t i = 0; i < arrivals.size(); i++) {
    if (i) cycle += arrivals[i].delta;
    out.push_back(Record{cycle, arrivals[i].t, arrivals[i].beats});
  }
  return out;
}

// Code changes through the register port: a change before word i needs a
// register write that completes in [SOC of word i-1, SOC of word i - 1], and
// writes complete at most once every 3 cycles. Writes are placed as early as
// possible, which is optimal for a chain of windows. Without gaps inside
// words, the SOC of a word is its V.
constexpr int kWriteSpacing = 3;

bool port_producible(const std::vector<Arrival>& words, std::string* why) {
  long soc = 0;
  long last_write = -1000;
  for (size_t i = 1; i < words.size(); i++) {
    // The record spacing is V_i + B_i - V_(i-1) - B_(i-1)
    long next_soc = soc + words[i].delta - words[i].beats + words[i - 1].beats;
    bool change = words[i].t != words[i - 1].t || words[i].beats != words[i - 1].beats;
    if (change) {
      long write = std::max(soc, last_write + kWriteSpacing);
      if (write > next_soc - 1) {
        std::ostringstream msg;
        msg << "code change before word " << i << " needs a write in cycles " << soc << " to " << next_soc - 1
            << " but the port is busy until " << write;
        *why = msg.str();
        return false;
      }
      last_write = write;
    }
    soc = next_soc;
  }
  return true;
}

std::string describe(const std::vector<Arrival>& words) {
  std::ostringstream out;
  for (size_t i = 0; i < words.size(); i++) {
    if (i) out << ", ";
    out << "(+" << words[i].delta << " t" << words[i].t << " B" << words[i].beats << ")";
  }
  return out.str();
}

// Locator slots held from allocation (ingress, cycle E + 1) to the Chien
// read (V + K_CHIEN), or from the record (E + SYN_DELAY) when from_record.
// Going back from the cycle counted, each earlier word ends at least its
// successor's beats before, and best[d] is the most words that can end d or
// more cycles before it.
int slot_peak(bool from_record) {
  int start = from_record ? g_tl.syn_delay : 1;
  int horizon = g_tl.k_chien + kBMax + 2;
  std::vector<int> best(horizon + 2, 0);
  for (int d = horizon; d >= 0; d--) {
    best[d] = best[d + 1];
    for (int b = 2; b <= kBMax; b++) {
      // Held from E + start through E - b + 1 + K_CHIEN
      if (d < start || d > g_tl.k_chien + 1 - b) continue;
      best[d] = std::max(best[d], 1 + best[std::min(d + b, horizon + 1)]);
    }
  }
  return best[0];
}

// Replay case files: one word per line, "gap n t limit mode k [err=P,...]
// [era=Q,...]", with gap the idle cycles before the first beat and k the
// beats sent
struct Word {
  int gap;
  int n;
  int t;
  int limit;
  bool correct;
  int k;
  int erased;
};

std::vector<Word> read_words(const std::string& path) {
  std::ifstream in(path);
  if (!in) {
    std::fprintf(stderr, "solver_timing: cannot read %s\n", path.c_str());
    std::exit(2);
  }
  std::vector<Word> out;
  std::string line;
  int number = 0;
  while (std::getline(in, line)) {
    number++;
    line = line.substr(0, line.find('#'));
    std::istringstream fields(line);
    Word w{};
    std::string mode;
    if (!(fields >> w.gap)) continue;
    bool ok = static_cast<bool>(fields >> w.n >> w.t >> w.limit >> mode >> w.k);
    int beats = (w.n + kLanes - 1) / kLanes;
    ok = ok && (mode == "correct" || mode == "detect") && w.gap >= 0 && w.t >= 1 && w.t <= kTMax &&
         w.n <= kNMax && w.n > kLanes * w.t && w.limit >= 0 && w.limit <= w.t && w.k >= 1 && w.k <= beats;
    std::string option;
    while (ok && fields >> option) {
      if (option.rfind("era=", 0) == 0) {
        w.erased = static_cast<int>(std::count(option.begin(), option.end(), ',')) + 1;
      } else if (option.rfind("err=", 0) != 0) {
        ok = false;
      }
    }
    if (!ok) {
      std::fprintf(stderr, "solver_timing: %s:%d: cannot parse \"%s\"\n", path.c_str(), number, line.c_str());
      std::exit(2);
    }
    w.correct = mode == "correct";
    out.push_back(w);
  }
  return out;
}

// Records of the iterated words: correct mode, complete, f <= 2t
std::vector<Record> records_of(const std::vector<Word>& words) {
  std::vector<Record> out;
  long first_beat = 0;
  for (const Word& w : words) {
    int beats = (w.n + kLanes - 1) / kLanes;
    first_beat += w.gap;
    if (w.correct && w.k == beats && w.erased <= 2 * w.t) {
      out.push_back(Record{first_beat + beats - 1 + g_tl.syn_delay, w.t, beats});
    }
    first_beat += w.k;
  }
  return out;
}

void write_expect(std::ostream& out, const Replayed& r) {
  for (size_t i = 0; i < r.wait.size(); i++) out << r.wait[i] << " " << r.write_v[i] << "\n";
}

void write_cases(const std::string& dir, const std::vector<std::pair<std::string, std::vector<Arrival>>>& sections,
                 int section_gap) {
  std::string words_path = dir + "/solver_worst.words";
  std::ofstream words(words_path);
  if (!words) {
    std::fprintf(stderr, "solver_timing: cannot write %s\n", words_path.c_str());
    std::exit(2);
  }
  words << "# Worst solver sequences, generated with solver_worst.expect by\n"
           "# dv/analysis/solver_timing.cpp (make timing-solver). Each section starts\n"
           "# from an idle solver.\n"
           "# gap n t limit mode k err=...\n";
  std::vector<int> wait;
  std::vector<int> write_v;
  for (const auto& section : sections) {
    const std::vector<Arrival>& seq = section.second;
    Replayed alone = replay(records_of(seq));
    wait.insert(wait.end(), alone.wait.begin(), alone.wait.end());
    write_v.insert(write_v.end(), alone.write_v.begin(), alone.write_v.end());
    words << "# " << section.first << "\n";
    for (size_t i = 0; i < seq.size(); i++) {
      int beats = seq[i].beats;
      int t = seq[i].t;
      int gap = i == 0 ? section_gap : seq[i].delta - beats;
      int n = std::min(beats * kLanes, kNMax);
      // t errors, one in each of the first t beats
      words << gap << " " << n << " " << t << " " << t << " correct " << beats << " err=";
      for (int j = 0; j < t; j++) words << (j ? "," : "") << kLanes * j + (5 * j + t) % kLanes;
      words << "\n";
    }
  }
  words.close();

  // The whole file must time as its sections alone
  Replayed whole = replay(records_of(read_words(words_path)));
  if (whole.wait != wait || whole.write_v != write_v) {
    std::fprintf(stderr, "solver_timing: sections of %s interact, lengthen the gap\n", words_path.c_str());
    std::exit(2);
  }
  std::ofstream expect(dir + "/solver_worst.expect");
  expect << "# Solver timing of each iterated word of solver_worst.words, generated with\n"
            "# it by dv/analysis/solver_timing.cpp: wait from record to engine load, and\n"
            "# locator write cycle after V\n";
  write_expect(expect, whole);
}

// Random traffic at line rate with detect-only, cut, uncorrectable and
// erased words, and only the code changes that the register port can
// deliver. It checks the cycle model against the RTL beyond the worst
// sequences. Draws use the generator's raw output, which is the same on
// every platform.
void write_mixed(const std::string& dir, int count, uint32_t seed) {
  std::mt19937 rng(seed);
  auto draw = [&](int low, int high) { return low + static_cast<int>(rng() % static_cast<uint32_t>(high - low + 1)); };
  auto positions = [&](int how_many, int n, std::set<int>* taken) {
    std::vector<int> out;
    while (static_cast<int>(out.size()) < how_many) {
      int p = draw(0, n - 1);
      if (taken->insert(p).second) out.push_back(p);
    }
    std::sort(out.begin(), out.end());
    return out;
  };

  std::string path = dir + "/solver_worst_mixed.words";
  std::ofstream words(path);
  if (!words) {
    std::fprintf(stderr, "solver_timing: cannot write %s\n", path.c_str());
    std::exit(2);
  }
  words << "# Random solver traffic with every kind of word, generated with\n"
           "# solver_worst_mixed.expect by dv/analysis/solver_timing.cpp (make timing-solver).\n"
           "# gap n t limit mode k [err=P,...] [era=Q,...]\n";
  int n = kNMax;
  int t = kTMax;
  bool detect = false;
  long soc = 0;
  long last_write = -1000;
  int last_k = 0;
  for (int i = 0; i < count; i++) {
    int gap = i == 0 ? 100 : (draw(0, 3) == 0 ? draw(1, 6) : 0);
    long next_soc = soc + last_k + gap;
    if (i == 0 || draw(0, 99) < 65) {
      int new_t = draw(0, 9) < 6 ? draw(1, kTMax) : std::vector<int>{1, 2, 14, 15}[draw(0, 3)];
      int beats = draw(new_t + 1, kBMax);
      int low = std::max(kLanes * (beats - 1), kLanes * new_t) + 1;
      int new_n = draw(low, std::min(kLanes * beats, kNMax));
      bool new_detect = draw(0, 99) < 8;
      long write = std::max(soc, last_write + kWriteSpacing);
      if (i == 0 || write <= next_soc - 1) {
        if (i > 0) last_write = write;
        n = new_n;
        t = new_t;
        detect = new_detect;
      }
    }
    int beats = (n + kLanes - 1) / kLanes;
    int k = beats;
    if (i + 1 < count && draw(0, 99) < 8) k = draw(1, beats - 1);

    // Errors and erasures: mostly decodable, some past the limit, some
    // with too many erasures to iterate
    int roll = draw(0, 99);
    int errors;
    int erased;
    if (roll < 5) {
      errors = t + draw(1, 3);
      erased = 0;
    } else if (roll < 9) {
      errors = 0;
      erased = std::min(draw(2 * t + 1, 2 * kTMax + 1), n);
    } else {
      errors = draw(0, t);
      erased = draw(0, 2 * t - 2 * errors);
    }
    std::set<int> taken;
    std::vector<int> err = positions(errors, n, &taken);
    std::vector<int> era = positions(erased, n, &taken);
    words << gap << " " << n << " " << t << " " << t << " " << (detect ? "detect" : "correct") << " " << k;
    for (int list = 0; list < 2; list++) {
      const std::vector<int>& values = list ? era : err;
      if (values.empty()) continue;
      words << (list ? " era=" : " err=");
      for (size_t j = 0; j < values.size(); j++) words << (j ? "," : "") << values[j];
    }
    words << "\n";
    soc = next_soc;
    last_k = k;
  }
  words.close();

  std::ofstream expect(dir + "/solver_worst_mixed.expect");
  expect << "# Solver timing of each iterated word of solver_worst_mixed.words, generated\n"
            "# with it by dv/analysis/solver_timing.cpp: wait from record to engine load,\n"
            "# and locator write cycle after V\n";
  write_expect(expect, replay(records_of(read_words(path))));
}

}  // namespace

int main(int argc, char** argv) {
  std::string defs = "rtl/include/acf_defs.vh";
  std::string cases;
  std::string expect_for;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg == "--defs" && i + 1 < argc) {
      defs = argv[++i];
    } else if (arg == "--cases" && i + 1 < argc) {
      cases = argv[++i];
    } else if (arg == "--expect" && i + 1 < argc) {
      expect_for = argv[++i];
    } else {
      std::fprintf(stderr, "usage: solver_timing [--defs acf_defs.vh] [--cases DIR] [--expect WORDS]\n");
      return 2;
    }
  }
  g_tl = read_timeline(defs);

  // Timing of one case file only
  if (!expect_for.empty()) {
    Replayed r = replay(records_of(read_words(expect_for)));
    write_expect(std::cout, r);
    return 0;
  }

  auto start = std::chrono::steady_clock::now();
  Search search;
  explore(search);
  double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();

  std::printf("solver_timing: %zu states, %llu expansions, %llu records searched in %.1f s\n",
              search.vertices.size(), static_cast<unsigned long long>(search.expansions),
              static_cast<unsigned long long>(search.records), seconds);
  std::printf("solver_timing: K_CHIEN %d, locator write deadline V + %d, input queue %d, slots %d\n", g_tl.k_chien,
              g_tl.k_chien - 1, g_tl.queue_depth, g_tl.slots);
  std::printf("solver_timing:  t  worst wait  latest write\n");
  for (int t = 1; t <= kTMax; t++) {
    std::printf("solver_timing: %2d  %10d  V + %d\n", t, search.wait_by_t[t], search.write_by_t[t]);
  }

  struct Figure {
    const char* name;
    Worst* worst;
  };
  Figure figures[] = {{"worst wait", &search.wait}, {"latest write", &search.write}, {"peak queue", &search.queue}};
  std::vector<std::pair<std::string, std::vector<Arrival>>> sections;
  bool port_all = true;
  for (const Figure& f : figures) {
    std::vector<Arrival> seq = path_to(search, *f.worst);
    Replayed r = replay(records_of(seq));
    std::string why;
    bool producible = port_producible(seq, &why);
    port_all = port_all && producible;
    std::printf("solver_timing: %s %d from %zu words (+cycles since the last record, t, beats):\n", f.name,
                f.worst->value, seq.size());
    std::printf("solver_timing:   %s\n", describe(seq).c_str());
    std::printf("solver_timing:   last word wait %d, write V + %d; peak queue %d; both engines done together: %s; %s\n",
                r.wait.back(), r.write_v.back(), r.peak_queue, r.both_done ? "yes" : "no",
                producible ? "the register port can produce it" : why.c_str());
    int replayed = f.worst == &search.wait ? r.wait.back() : f.worst == &search.write ? r.write_v.back() : r.peak_queue;
    if (replayed != f.worst->value) {
      std::printf("solver_timing: FAIL: the sequence replays to %d\n", replayed);
      return 2;
    }
    std::ostringstream title;
    title << f.name << " " << f.worst->value;
    sections.push_back({title.str(), seq});
  }

  std::printf("solver_timing: worst wait %d cycles\n", search.wait.value);
  std::printf("solver_timing: latest locator write V + %d, read at V + %d, margin %d cycles\n", search.write.value,
              g_tl.k_chien, g_tl.k_chien - search.write.value);
  std::printf("solver_timing: peak input queue %d of %d\n", search.queue.value, g_tl.queue_depth);
  std::printf("solver_timing: peak locator slots %d of %d (allocation to read), %d (record to read)\n",
              slot_peak(false), g_tl.slots, slot_peak(true));
  std::printf("solver_timing: the worst sequences %s by the register port\n",
              port_all ? "can all be produced" : "cannot all be produced");

  if (!cases.empty()) {
    write_cases(cases, sections, 200);
    write_mixed(cases, 600, 1);
  }

  bool fail = false;
  if (search.misses) {
    std::printf("solver_timing: FAIL: %llu records miss the deadline\n", static_cast<unsigned long long>(search.misses));
    fail = true;
  }
  if (search.overflows) {
    std::printf("solver_timing: FAIL: %llu records overflow the input queue, first after %s\n",
                static_cast<unsigned long long>(search.overflows), describe(path_to(search, search.overflow)).c_str());
    fail = true;
  }
  return fail ? 1 : 0;
}
