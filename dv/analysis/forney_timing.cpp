// Exhaustive search of Forney queue, gather-row and error-row timing.

#include <algorithm>
#include <cstddef>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <string>
#include <unordered_set>
#include <vector>

namespace {

// Design figures of the default build
const int kLanes = 32;
const int kTMax = 15;
const int kBeatsMax = 17;
const int kForneyLanes = 4;
const int kQueueDepth = 64;
const int kPickToComplete = 5;
const int kChienOffset = 66;
const int kChienPush = 4;
const int kReadLead = 2;
const int kSynDelay = 4;
const int kScheduleDepth = 64;
const int kGatherMax = 32;

struct Options {
  int gather = 16;
  int latency = 95;
  bool stop_on_fault = false;
  std::string words_out;
  std::string expect_out;
};

// The input is a sequence of words and idle cycles. Cut, detect-only and
// non-iterated words push nothing and count as idle cycles, and so does a gap
// inside a word, which only moves its virtual start. A word of B beats
// (2 <= B <= 17) is legal with t <= B - 1, and its locator has at most
// L <= 2t roots whatever its verdict: Chien pushes nothing unless
// deg Lambda = L and 2L - F <= 2 limit with F <= 2t, and a locator of degree
// L has at most L roots. Any spread of up to
// 2 min(15, B - 1) roots over the beats can be reached, erasures alone place
// them anywhere, and the pad lanes limit nothing because n = 32 B leaves 32
// valid lanes in every beat. A smaller t, limit or n only removes patterns.
int word_budget(int beats) { return 2 * std::min(kTMax, beats - 1); }

// State. Earlier rows are never delayed by later ones: the queue is drained
// in order, and a row waits only for gather rows held by older rows. So the
// whole schedule of a row is fixed when it is pushed, and we compute it then.
// All that a new row sees of the past is:
//   front  the next free pick position, 4 * cycle + lane, relative to now
//   drain  the drain cycles of the last GATHER rows, relative to now, or -1
//          once drained, because a drained row constrains nothing
// together with the word in progress (beats left, roots left). The queue
// count after a push is at most front - 4, and exactly that when no pick
// between now and the front is held by full gather rows, which the search
// counts. The cycle model further down replays every witness to give exact
// occupancies.

struct State {
  int8_t beats_left;
  int8_t roots_left;
  int16_t front;
  int8_t drain[kGatherMax];
};

struct Node {
  State state;
  int parent;
  int8_t push;
  int8_t word_beats;  // beats of a word starting in this cycle, else 0
};

struct PushResult {
  int front;
  int first_cycle;
  int write_cycle;
  bool gather_stall;
  int gather_used;
};

// Chien pushes the roots of beat b of an iterated word in cycle
// P = V + K_CHIEN + b + CHIEN_PUSH, one push per beat with roots, and they can
// be picked from P + 1. The pick takes up to four entries per cycle in queue
// order. It stops at the first entry of a row when the rows in use plus those
// opened earlier in the cycle reach GATHER. For row r that count is r - 1 minus
// the rows drained before the cycle, so row r opens only after row r - GATHER
// has drained. A row whose last entry is picked in cycle c is complete in
// c + 5, it drains in the first cycle in which it is complete and every older
// row has drained, and the error row is written in the next cycle. The
// corrector reads the row of beat b in V + LATENCY + b - READ_LEAD, and the
// write must come at least one cycle earlier, so a row pushed in P is due by
// P + 22 at LATENCY = 95.
//
// Schedule a row of `count` roots pushed in cycle 0
PushResult schedule_row(State &state, int gather, int count) {
  PushResult result;
  int start = std::max<int>(state.front, kForneyLanes);
  int gated = kForneyLanes * (state.drain[0] + 1);
  result.gather_stall = gated > start;
  int first = std::max(start, gated);
  int last = first + count - 1;
  int last_cycle = last / kForneyLanes;
  int drained = std::max(last_cycle + kPickToComplete, state.drain[gather - 1] + 1);
  for (int i = 0; i + 1 < gather; i++) state.drain[i] = state.drain[i + 1];
  state.drain[gather - 1] = drained;
  state.front = last + 1;
  result.front = last + 1;
  result.first_cycle = first / kForneyLanes;
  result.write_cycle = drained + 1;
  result.gather_used = 0;
  for (int i = 0; i < gather; i++)
    if (state.drain[i] > result.first_cycle) result.gather_used++;
  return result;
}

void advance(State &state, int gather) {
  state.front = std::max(0, state.front - kForneyLanes);
  for (int i = 0; i < gather; i++) state.drain[i] = std::max(-1, state.drain[i] - 1);
}

// Dominance. Every future pick and drain cycle is a maximum of sums of the
// front, the drains and the push cycles, so a later front or later drains can
// only make every future row later and the queue fuller. More roots left at
// the same beats left allow every continuation that fewer roots allow. So a
// state is dropped when a kept state with the same beats left is at least as
// large in all three, and the search still covers every legal sequence.
// Different beats left are not compared, because neither a shorter nor a
// longer rest of the word allows every continuation of the other.
bool covers(const State &big, const State &small, int gather) {
  if (big.roots_left < small.roots_left || big.front < small.front) return false;
  for (int i = 0; i < gather; i++)
    if (big.drain[i] < small.drain[i]) return false;
  return true;
}

std::string key_of(const State &state, int gather) {
  std::string key(reinterpret_cast<const char *>(&state), offsetof(State, drain) + gather);
  return key;
}

// One cycle of input: roots pushed and, for the first beat of a word, its beats
struct Cycle {
  int push;
  int word_beats;
};

struct Witness {
  int node = -1;
  int push = 0;
  int word_beats = 0;
  int value = 0;
};

struct SearchResult {
  long states = 0;
  long kept = 0;
  int least_margin = 1 << 20;
  int peak_queue_bound = 0;
  int peak_gather = 0;
  long stall_pushes = 0;
  Witness margin_witness;
  Witness queue_witness;
  Witness gather_witness;
  Witness stall_witness;
  Witness queue48_witness;
  bool fault = false;
};

std::vector<Node> nodes;

std::vector<Cycle> path_to(const Witness &witness) {
  std::vector<Cycle> cycles;
  cycles.push_back({witness.push, witness.word_beats});
  for (int index = witness.node; nodes[index].parent >= 0; index = nodes[index].parent)
    cycles.push_back({nodes[index].push, nodes[index].word_beats});
  std::reverse(cycles.begin(), cycles.end());
  return cycles;
}

SearchResult search(const Options &options) {
  const int gather = options.gather;
  const int deadline = options.latency - kReadLead - 1 - kChienOffset - kChienPush;
  SearchResult result;
  std::vector<std::vector<int>> kept(kBeatsMax);
  std::unordered_set<std::string> seen;
  std::deque<int> work;
  std::vector<bool> dead;

  Node root{};
  root.parent = -1;
  for (int i = 0; i < kGatherMax; i++) root.state.drain[i] = -1;
  nodes.push_back(root);
  dead.push_back(false);
  kept[0].push_back(0);
  work.push_back(0);

  while (!work.empty() && !(options.stop_on_fault && result.fault)) {
    int index = work.front();
    work.pop_front();
    if (dead[index]) continue;
    result.states++;
    State state = nodes[index].state;

    // Inputs of this cycle: (roots, beats of a word starting now, next state)
    struct Choice {
      int push;
      int word_beats;
      int beats_left;
      int roots_left;
    };
    std::vector<Choice> choices;
    if (state.beats_left == 0) {
      choices.push_back({0, 0, 0, 0});
      for (int beats = 2; beats <= kBeatsMax; beats++)
        for (int roots = 0; roots <= word_budget(beats); roots++)
          choices.push_back({roots, beats, beats - 1, word_budget(beats) - roots});
    } else {
      for (int roots = 0; roots <= state.roots_left; roots++) {
        bool last = state.beats_left == 1;
        choices.push_back({roots, 0, last ? 0 : state.beats_left - 1,
                           last ? 0 : state.roots_left - roots});
      }
    }

    for (const Choice &choice : choices) {
      State next = state;
      next.beats_left = static_cast<int8_t>(choice.beats_left);
      next.roots_left = static_cast<int8_t>(choice.roots_left);
      Witness here{index, choice.push, choice.word_beats, 0};
      if (choice.push > 0) {
        PushResult pushed = schedule_row(next, gather, choice.push);
        int margin = deadline - pushed.write_cycle;
        int queue_bound = pushed.front - kForneyLanes;
        if (margin < result.least_margin) {
          result.least_margin = margin;
          result.margin_witness = here;
          result.margin_witness.value = margin;
        }
        if (queue_bound > result.peak_queue_bound) {
          result.peak_queue_bound = queue_bound;
          result.queue_witness = here;
          result.queue_witness.value = queue_bound;
        }
        if (queue_bound >= 48 && result.queue48_witness.node < 0) {
          result.queue48_witness = here;
          result.queue48_witness.value = queue_bound;
        }
        if (pushed.gather_used > result.peak_gather) {
          result.peak_gather = pushed.gather_used;
          result.gather_witness = here;
          result.gather_witness.value = pushed.gather_used;
        }
        if (pushed.gather_stall) {
          result.stall_pushes++;
          if (result.stall_witness.node < 0) result.stall_witness = here;
        }
        if (margin < 0 || queue_bound > kQueueDepth) result.fault = true;
      }
      advance(next, gather);

      std::string key = key_of(next, gather);
      if (!seen.insert(key).second) continue;
      std::vector<int> &list = kept[next.beats_left];
      bool covered = false;
      for (int other : list)
        if (covers(nodes[other].state, next, gather)) {
          covered = true;
          break;
        }
      if (covered) continue;
      int added = static_cast<int>(nodes.size());
      size_t keep = 0;
      for (size_t i = 0; i < list.size(); i++) {
        if (covers(next, nodes[list[i]].state, gather))
          dead[list[i]] = true;
        else
          list[keep++] = list[i];
      }
      list.resize(keep);
      list.push_back(added);
      nodes.push_back({next, index, static_cast<int8_t>(choice.push),
                       static_cast<int8_t>(choice.word_beats)});
      dead.push_back(false);
      work.push_back(added);
    }
  }
  for (const auto &list : kept) result.kept += static_cast<long>(list.size());
  return result;
}

// Explicit cycle model of the queue, the pick, the gather rows and the row
// writes, register by register, for replays and traces.
struct Trace {
  std::vector<int> queue;   // queue count register in each cycle
  std::vector<int> gather;  // gather rows in use in each cycle
  std::vector<int> picks;
  std::vector<bool> stall;
  std::vector<int> push_cycle;   // per row
  std::vector<int> write_cycle;  // per row
};

Trace replay(const std::vector<Cycle> &cycles, int gather) {
  const int open_slot = -1;
  Trace trace;
  std::deque<int> rows;
  std::deque<int> slots;  // cycles until complete, open_slot while picking
  std::deque<int> slot_rows;
  bool head_open = false;
  int pushed_rows = 0;
  int picked_rows = 0;
  int total_rows = 0;
  for (const Cycle &cycle : cycles)
    if (cycle.push > 0) total_rows++;
  trace.write_cycle.assign(total_rows, -1);

  for (int now = 0;; now++) {
    bool inputs_done = now >= static_cast<int>(cycles.size());
    int written = 0;
    for (int cycle : trace.write_cycle)
      if (cycle >= 0) written++;
    if (inputs_done && written == total_rows && slots.empty() && rows.empty()) break;

    int queued = 0;
    for (int count : rows) queued += count;
    trace.queue.push_back(queued);
    trace.gather.push_back(static_cast<int>(slots.size()));

    // Pick
    int used = static_cast<int>(slots.size());
    int taken = 0;
    int fresh = 0;
    bool stalled = false;
    std::deque<int> next_slots = slots;
    std::deque<int> next_slot_rows = slot_rows;
    while (taken < kForneyLanes && !rows.empty()) {
      bool first = !head_open;
      if (first && used + fresh >= gather) {
        stalled = true;
        break;
      }
      if (first) {
        fresh++;
        next_slots.push_back(open_slot);
        next_slot_rows.push_back(picked_rows);
        head_open = true;
      }
      rows.front()--;
      taken++;
      if (rows.front() == 0) {
        rows.pop_front();
        head_open = false;
        next_slots.back() = kPickToComplete;
        picked_rows++;
      }
    }
    trace.picks.push_back(taken);
    trace.stall.push_back(stalled);

    // Drain of the oldest row, written in the next cycle
    if (!slots.empty() && slots.front() == 0) {
      trace.write_cycle[next_slot_rows.front()] = now + 1;
      next_slots.pop_front();
      next_slot_rows.pop_front();
    }

    // Push
    if (!inputs_done && cycles[now].push > 0) {
      rows.push_back(cycles[now].push);
      trace.push_cycle.push_back(now);
      pushed_rows++;
    }

    for (int &slot : next_slots)
      if (slot > 0) slot--;
    slots = next_slots;
    slot_rows = next_slot_rows;
  }
  return trace;
}

struct Segment {
  std::string title;
  std::vector<Cycle> cycles;
};

// Words of a segment in the case file format, with every root an erasure.
// Roots of a beat are spread over the lanes so that the compaction sees
// scattered masks rather than a packed prefix.
void write_words(FILE *out, const std::vector<Cycle> &cycles, int lead_gap) {
  int gap = lead_gap;
  size_t index = 0;
  while (index < cycles.size()) {
    if (cycles[index].word_beats == 0) {
      gap++;
      index++;
      continue;
    }
    int beats = cycles[index].word_beats;
    int t = std::min(kTMax, beats - 1);
    std::vector<int> positions;
    for (int beat = 0; beat < beats; beat++) {
      int roots = cycles[index + beat].push;
      std::vector<bool> taken(kLanes, false);
      for (int root = 0; root < roots; root++) {
        int lane = (root * 7 + beat * 3) % kLanes;
        while (taken[lane]) lane = (lane + 1) % kLanes;
        taken[lane] = true;
        positions.push_back(kLanes * beat + lane);
      }
    }
    std::sort(positions.begin(), positions.end());
    std::fprintf(out, "%d %d %d %d correct %d", gap, kLanes * beats, t, t, beats);
    for (size_t i = 0; i < positions.size(); i++)
      std::fprintf(out, "%s%d", i ? "," : " era=", positions[i]);
    std::fprintf(out, "\n");
    gap = 0;
    index += beats;
  }
}

// Cycles of a segment with the word beats after the last push filled in
std::vector<Cycle> complete_words(std::vector<Cycle> cycles) {
  int left = 0;
  for (const Cycle &cycle : cycles) {
    if (cycle.word_beats) left = cycle.word_beats;
    if (left) left--;
  }
  while (left-- > 0) cycles.push_back({0, 0});
  return cycles;
}

struct Figures {
  int rows = 0;
  int least_margin = 1 << 20;
  int peak_queue = 0;
  int peak_gather = 0;
  int held_picks = 0;
};

Figures replay_figures(const std::vector<Cycle> &cycles, int gather, int deadline) {
  Trace trace = replay(cycles, gather);
  Figures figures;
  figures.rows = static_cast<int>(trace.write_cycle.size());
  for (size_t i = 0; i < trace.write_cycle.size(); i++)
    figures.least_margin =
        std::min(figures.least_margin, trace.push_cycle[i] + deadline - trace.write_cycle[i]);
  for (size_t i = 0; i < trace.queue.size(); i++) {
    figures.peak_queue = std::max(figures.peak_queue, trace.queue[i]);
    figures.peak_gather = std::max(figures.peak_gather, trace.gather[i]);
    if (trace.stall[i]) figures.held_picks++;
  }
  return figures;
}

// Idle cycles between segments, enough for the Forney unit to empty
const int kSeparation = 40;

bool write_cases(const Options &options, const std::vector<Segment> &segments, int deadline) {
  std::vector<Cycle> all;
  for (const Segment &segment : segments) {
    if (!all.empty()) all.insert(all.end(), kSeparation, Cycle{0, 0});
    all.insert(all.end(), segment.cycles.begin(), segment.cycles.end());
  }
  Trace trace = replay(all, options.gather);

  // Every segment must start from an empty unit, so each keeps its own figures
  int least = 1 << 20;
  for (size_t i = 0; i < trace.write_cycle.size(); i++)
    least = std::min(least, trace.push_cycle[i] + deadline - trace.write_cycle[i]);
  for (const Segment &segment : segments)
    least = std::min(least, replay_figures(segment.cycles, options.gather, deadline).least_margin);
  if (trace.push_cycle.empty()) {
    std::fprintf(stderr, "no row to write\n");
    return false;
  }

  FILE *words = std::fopen(options.words_out.c_str(), "w");
  FILE *expect = std::fopen(options.expect_out.c_str(), "w");
  if (!words || !expect) {
    std::fprintf(stderr, "cannot write %s or %s\n", options.words_out.c_str(),
                 options.expect_out.c_str());
    return false;
  }
  std::fprintf(words,
               "# Worst Forney sequences at %d gather rows, generated by\n"
               "# dv/analysis/forney_timing.cpp (make timing-forney). Every root is an erasure.\n"
               "# gap n t limit mode k era=positions\n",
               options.gather);
  bool first = true;
  for (const Segment &segment : segments) {
    Figures figures = replay_figures(segment.cycles, options.gather, deadline);
    std::fprintf(words, "# %s: margin %d, queue %d, gather %d\n", segment.title.c_str(),
                 figures.least_margin, figures.peak_queue, figures.peak_gather);
    write_words(words, segment.cycles, first ? 0 : kSeparation);
    first = false;
  }

  int origin = trace.push_cycle.front();
  int last = *std::max_element(trace.write_cycle.begin(), trace.write_cycle.end());
  std::fprintf(expect,
               "# Forney timing of forney_worst.words at %d gather rows, generated by\n"
               "# dv/analysis/forney_timing.cpp (make timing-forney). Cycles count from the\n"
               "# first push.\n"
               "# row INDEX PUSH WRITE\n"
               "# occupancy CYCLE QUEUE GATHER (register values in that cycle)\n",
               options.gather);
  for (size_t i = 0; i < trace.write_cycle.size(); i++)
    std::fprintf(expect, "row %zu %d %d\n", i, trace.push_cycle[i] - origin,
                 trace.write_cycle[i] - origin);
  for (int cycle = origin; cycle <= last + 1 && cycle < static_cast<int>(trace.queue.size());
       cycle++)
    std::fprintf(expect, "occupancy %d %d %d\n", cycle - origin, trace.queue[cycle],
                 trace.gather[cycle]);
  std::fclose(words);
  std::fclose(expect);
  return true;
}

// The search schedules each row at its push, the cycle model steps the
// registers. On random legal sequences both must give the same row writes,
// and the search's queue figure must never be below the cycle model's.
bool cross_check(int gather, int sequences) {
  uint64_t seed = 12345;
  auto draw = [&](int range) {
    seed = seed * 6364136223846793005ULL + 1442695040888963407ULL;
    return static_cast<int>((seed >> 33) % static_cast<uint64_t>(range));
  };
  for (int sequence = 0; sequence < sequences; sequence++) {
    std::vector<Cycle> cycles;
    while (cycles.size() < 300) {
      if (draw(4) == 0) {
        for (int idle = draw(6); idle > 0; idle--) cycles.push_back({0, 0});
        continue;
      }
      int beats = 2 + draw(kBeatsMax - 1);
      std::vector<int> roots(beats, 0);
      int budget = word_budget(beats) - draw(3);
      int spread = 1 + draw(beats);
      for (int root = 0; root < budget; root++) roots[draw(spread) * (beats - 1) / spread]++;
      if (draw(2)) std::reverse(roots.begin(), roots.end());
      for (int beat = 0; beat < beats; beat++)
        cycles.push_back({roots[beat], beat == 0 ? beats : 0});
    }
    Trace trace = replay(cycles, gather);
    State state{};
    for (int i = 0; i < kGatherMax; i++) state.drain[i] = -1;
    size_t row = 0;
    for (size_t now = 0; now < cycles.size(); now++) {
      int bound = -1;
      if (cycles[now].push > 0) {
        PushResult pushed = schedule_row(state, gather, cycles[now].push);
        bound = pushed.front - kForneyLanes;
        if (static_cast<int>(now) + pushed.write_cycle != trace.write_cycle[row]) {
          std::printf("forney_timing: row %zu of random sequence %d written in %d by the search, "
                      "%d by the cycle model\n", row, sequence,
                      static_cast<int>(now) + pushed.write_cycle, trace.write_cycle[row]);
          return false;
        }
        row++;
      }
      if (bound >= 0 && bound < trace.queue[now + 1]) {
        std::printf("forney_timing: queue %d in the cycle model above the search's %d\n",
                    trace.queue[now + 1], bound);
        return false;
      }
      advance(state, gather);
    }
  }
  return true;
}

}  // namespace

int main(int argc, char **argv) {
  Options options;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    auto value = [&](const char *name) -> std::string {
      if (i + 1 >= argc) {
        std::fprintf(stderr, "%s needs a value\n", name);
        std::exit(2);
      }
      return argv[++i];
    };
    if (arg == "--gather")
      options.gather = std::stoi(value("--gather"));
    else if (arg == "--latency")
      options.latency = std::stoi(value("--latency"));
    else if (arg == "--stop-on-fault")
      options.stop_on_fault = true;
    else if (arg == "--words")
      options.words_out = value("--words");
    else if (arg == "--expect")
      options.expect_out = value("--expect");
    else {
      std::fprintf(stderr, "usage: %s [--gather N] [--latency N] [--stop-on-fault] "
                   "[--words FILE --expect FILE]\n", argv[0]);
      return 2;
    }
  }
  if (options.gather < 1 || options.gather > kGatherMax) {
    std::fprintf(stderr, "--gather must be 1 to %d\n", kGatherMax);
    return 2;
  }
  const int deadline = options.latency - kReadLead - 1 - kChienOffset - kChienPush;

  const int random_sequences = 2000;
  if (!cross_check(options.gather, random_sequences)) return 1;

  SearchResult result = search(options);
  std::printf("forney_timing: %d gather rows, LATENCY %d, row due %d cycles after its push\n",
              options.gather, options.latency, deadline);
  std::printf("  search and cycle model agree on %d random sequences\n", random_sequences);
  std::printf("  states explored %ld, kept %ld\n", result.states, result.kept);

  std::vector<Segment> segments;
  auto add_segment = [&](const char *title, const Witness &witness) {
    if (witness.node < 0) return;
    std::vector<Cycle> cycles = complete_words(path_to(witness));
    for (const Segment &segment : segments)
      if (segment.cycles.size() == cycles.size() &&
          std::equal(cycles.begin(), cycles.end(), segment.cycles.begin(),
                     [](const Cycle &a, const Cycle &b) {
                       return a.push == b.push && a.word_beats == b.word_beats;
                     }))
        return;
    segments.push_back({title, cycles});
  };
  add_segment("least margin", result.margin_witness);
  add_segment("peak queue", result.queue_witness);
  add_segment("peak gather", result.gather_witness);
  add_segment("held pick", result.stall_witness);
  add_segment("queue 48", result.queue48_witness);

  std::printf("  search: least margin %d, queue at most %d of %d, gather at most %d of %d, "
              "held picks in %ld pushes\n",
              result.least_margin, result.peak_queue_bound, kQueueDepth, result.peak_gather,
              options.gather, result.stall_pushes);
  std::printf("  witnesses in the cycle model:\n");
  int least = 1 << 20;
  int peak_queue = 0;
  for (const Segment &segment : segments) {
    Figures figures = replay_figures(segment.cycles, options.gather, deadline);
    std::printf("    %-13s %2zu cycles, %2d rows, margin %2d, queue %2d, gather %2d, held picks %d\n",
                segment.title.c_str(), segment.cycles.size(), figures.rows, figures.least_margin,
                figures.peak_queue, figures.peak_gather, figures.held_picks);
    least = std::min(least, figures.least_margin);
    peak_queue = std::max(peak_queue, figures.peak_queue);
  }

  // The search is exact for margins, and its queue figure is exact when no
  // pick is held, so the witnesses must reproduce both.
  bool consistent = least == result.least_margin &&
                    (result.stall_pushes != 0 || peak_queue == result.peak_queue_bound);
  if (!consistent) {
    std::printf("forney_timing: the cycle model gives margin %d and queue %d, the search %d and "
                "%d\n", least, peak_queue, result.least_margin, result.peak_queue_bound);
    return 1;
  }

  if (!options.words_out.empty() || !options.expect_out.empty()) {
    if (options.words_out.empty() || options.expect_out.empty()) {
      std::fprintf(stderr, "--words and --expect go together\n");
      return 2;
    }
    if (!write_cases(options, segments, deadline)) return 1;
  }

  // Chien schedule. An iterated word of B beats ending in E = V + B - 1 is
  // in the schedule from its record (counted from E + SYN_DELAY + 1) to its
  // read in V + K_CHIEN. Words held in one cycle start at least B apart, so
  // their beats add up to at most K_CHIEN - SYN_DELAY, and the shortest
  // iterated word has two beats.
  int schedule_peak = (kChienOffset - kSynDelay) / 2;
  std::printf("  Chien schedule: at most %d of %d words (back-to-back 2-beat words)\n",
              schedule_peak, kScheduleDepth);
  if (schedule_peak > kScheduleDepth) result.fault = true;

  if (result.fault)
    std::printf("forney_timing: FAIL, a legal sequence writes a row late or overflows the queue\n");
  else
    std::printf("forney_timing: PASS, margin %d cycles, queue %d of %d, gather %d of %d\n",
                result.least_margin, result.peak_queue_bound, kQueueDepth, result.peak_gather,
                options.gather);
  return result.fault ? 1 : 0;
}
