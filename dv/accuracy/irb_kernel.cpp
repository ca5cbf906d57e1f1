// Layered mu-EMS decoder in the bit-accurate model's arithmetic, with experiment switches
#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstring>
#include <vector>

namespace {

using i64 = int64_t;

constexpr int ECN_LAG = 8;
constexpr int ECN_VIS = 4;
constexpr i64 CHAN_AMP = 32;
constexpr int RECIP_FRAC = 24;
constexpr int SCALE_FRAC = 5;
constexpr int Q_MAX = 256;

}  // namespace

extern "C" {

// Every field is 64 bits so that ctypes can mirror the layout as a plain array
struct IrbOptions {
  i64 nm;
  i64 vmax;
  i64 p;
  i64 dmax;
  i64 chan_float;
  i64 frac_bits;
  i64 mu_enable;
  i64 offset;
  i64 scale;
  i64 ecn_exact;
  i64 floor_mode;
  i64 floor_delta;
  i64 bubble_rows;
  i64 bubble_cols;
  i64 extra_steps;
  i64 post_floor_mode;
  i64 post_floor_delta;
  i64 chan_floor_delta;
};

struct IrbCode {
  i64 q;
  i64 n;
  i64 m;
  const i64* row_start;
  const i64* cols;
  const i64* h;
  const i64* hinv;
  const i64* mul;
};
}

namespace {

enum FloorMode { FLOOR_FULL_LAST = 0, FLOOR_EXACT = 1, FLOOR_LAST_MINUS = 2, FLOOR_FULL_MINUS = 3 };
enum PostFloorMode { POST_FLOOR_SUM = 0, POST_FLOOR_DROPPED = 1, POST_FLOOR_KEPT_MINUS = 2, POST_FLOOR_SUM_MINUS = 3 };

struct Msg {
  int len = 0;
  int sym[Q_MAX];
  i64 val[Q_MAX];
  i64 floor = 0;
  i64 bound = 0;
  bool has_bound = false;

  i64 bound_value() const { return has_bound ? bound : floor; }
};

struct Entry {
  int sym;
  i64 val;
};

bool value_before(const Entry& a, const Entry& b) {
  if (a.val != b.val) return a.val > b.val;
  return a.sym < b.sym;
}

int log2_of(i64 q) {
  int bits = 0;
  while ((i64(1) << bits) < q) bits++;
  return bits;
}

i64 floor_shift(i64 value, int bits) {
  // Arithmetic shift on purpose, so negative sums round down like Python
  return value >> bits;
}

i64 mean_of(const Msg& msg, i64 q) {
  i64 total = 0;
  for (int e = 0; e < msg.len; e++) total += msg.val[e];
  total += (q - msg.len) * msg.floor;
  return floor_shift(total, log2_of(q));
}

struct Decoder {
  const IrbCode& code;
  const IrbOptions& opt;
  int q;
  int nm;
  i64 vmax;

  Decoder(const IrbCode& c, const IrbOptions& o)
      : code(c), opt(o), q(int(c.q)), nm(int(o.nm)), vmax(o.vmax) {}

  int mul(int a, int b) const { return int(code.mul[a * q + b]); }

  // Channel list

  void flip_patterns(const i64* cost, int m, int keep, std::vector<std::pair<i64, int>>& out) const {
    int ranking[8];
    for (int i = 0; i < m; i++) ranking[i] = i;
    std::stable_sort(ranking, ranking + m, [&](int a, int b) {
      if (cost[a] != cost[b]) return cost[a] < cost[b];
      return a < b;
    });
    std::vector<std::pair<i64, int>> patterns{{0, 0}};
    std::vector<std::pair<i64, int>> merged;
    for (int r = 0; r < m; r++) {
      int bit = ranking[r];
      merged.clear();
      size_t i = 0, j = 0;
      size_t count = patterns.size();
      while (int(merged.size()) < keep && (i < count || j < count)) {
        if (j == count || (i < count && patterns[i].first <= patterns[j].first + cost[bit])) {
          merged.push_back(patterns[i]);
          i++;
        } else {
          merged.push_back({patterns[j].first + cost[bit], patterns[j].second | (1 << bit)});
          j++;
        }
      }
      patterns.swap(merged);
    }
    out = patterns;
  }

  int chan_list(const i64* sums, i64 count, bool shortened, Msg& out) const {
    int m = log2_of(q);
    out.has_bound = false;
    if (shortened) {
      out.len = 1;
      out.sym[0] = 0;
      out.val[0] = vmax;
      out.floor = 0;
      return 0;
    }
    if (count == 0) {
      out.len = std::min(nm, q);
      for (int e = 0; e < out.len; e++) {
        out.sym[e] = e;
        out.val[e] = vmax;
      }
      out.floor = vmax;
      return 0;
    }

    // Distances from the k-fold constellation
    int hd = 0;
    for (int i = 0; i < m; i++)
      if (sums[i] > 0) hd |= 1 << i;
    i64 amp = count * CHAN_AMP;
    i64 d_hd = 0;
    i64 cost[8];
    for (int i = 0; i < m; i++) {
      i64 mag = std::llabs(sums[i]);
      d_hd += (mag - amp) * (mag - amp);
      cost[i] = 4 * amp * mag;
    }

    // Best patterns, one more for the floor when the list is capped
    int listed = std::min(nm, q);
    std::vector<std::pair<i64, int>> patterns;
    flip_patterns(cost, m, listed + 1, patterns);
    i64 dmax_k = count * count * opt.dmax * CHAN_AMP * CHAN_AMP;
    i64 recip_k = ((i64(1) << opt.p) - 1) * (i64(1) << RECIP_FRAC) / dmax_k;
    i64 values[Q_MAX + 1];
    for (size_t e = 0; e < patterns.size(); e++) {
      i64 dist = d_hd + patterns[e].first;
      if (opt.chan_float) {
        double unit = double((i64(1) << opt.p) - 1) / double(dmax_k);
        values[e] = -std::llround(double(dist) * unit * double(i64(1) << opt.frac_bits));
      } else {
        values[e] = ((dmax_k - std::min(dist, dmax_k)) * recip_k) >> RECIP_FRAC;
      }
    }

    i64 shift = vmax - values[0];
    out.len = listed;
    for (int e = 0; e < listed; e++) {
      out.sym[e] = hd ^ patterns[e].second;
      out.val[e] = values[e] + shift;
    }
    out.floor = int(patterns.size()) > listed ? values[listed] + shift : out.val[listed - 1];
    out.floor = std::max<i64>(out.floor - opt.chan_floor_delta, 0);
    return hd;
  }

  // VNU front

  static i64 value_in(const Msg& msg, int sym) {
    for (int e = 0; e < msg.len; e++)
      if (msg.sym[e] == sym) return msg.val[e];
    return msg.floor;
  }

  void vnu_front(const Msg& post, const Msg* old, int h, Msg& trunc, Msg& ext) const {
    static const Msg empty_msg{};
    const Msg& prev = old ? *old : empty_msg;

    // Extrinsic over the posterior's symbols
    i64 ext_floor = post.floor - prev.floor;
    Entry raw[Q_MAX];
    i64 top = ext_floor;
    for (int e = 0; e < post.len; e++) {
      raw[e].sym = post.sym[e];
      raw[e].val = std::max(post.val[e] - value_in(prev, post.sym[e]), ext_floor);
      if (e == 0 || raw[e].val > top) top = raw[e].val;
    }
    i64 shift = vmax - top;
    for (int e = 0; e < post.len; e++) raw[e].val = std::max<i64>(raw[e].val + shift, 0);
    std::sort(raw, raw + post.len, value_before);
    ext.len = post.len;
    for (int e = 0; e < post.len; e++) {
      ext.sym[e] = raw[e].sym;
      ext.val[e] = raw[e].val;
    }
    ext.floor = std::max<i64>(ext_floor + shift, 0);
    ext.has_bound = false;

    // mu rule, then permute by h
    i64 mu = mean_of(ext, q) - opt.offset;
    trunc.len = 0;
    for (int e = 0; e < ext.len; e++) {
      if (opt.mu_enable && ext.val[e] < mu) continue;
      trunc.sym[trunc.len] = mul(h, ext.sym[e]);
      trunc.val[trunc.len] = ext.val[e];
      trunc.len++;
    }
    trunc.floor = ext.floor;
    trunc.has_bound = false;
  }

  // Elementary check node

  struct Node {
    Msg msg;
    std::vector<int> vis;
    int level;
  };

  void full_vector(const Msg& msg, i64 fill, i64* vec) const {
    for (int s = 0; s < q; s++) vec[s] = fill;
    for (int e = 0; e < msg.len; e++) vec[msg.sym[e]] = msg.val[e];
  }

  void exact_values(const Msg& a, const Msg& b, i64* out) const {
    i64 va[Q_MAX], vb[Q_MAX];
    full_vector(a, a.bound_value(), va);
    full_vector(b, b.bound_value(), vb);
    for (int s = 0; s < q; s++) out[s] = INT64_MIN;
    if (a.len + b.len >= q) {
      for (int x = 0; x < q; x++)
        for (int y = 0; y < q; y++) out[x ^ y] = std::max(out[x ^ y], va[x] + vb[y]);
    } else {
      // A pair with neither symbol listed reaches every output symbol, so only listed rows and columns are walked
      for (int s = 0; s < q; s++) out[s] = a.bound_value() + b.bound_value();
      for (int e = 0; e < a.len; e++)
        for (int s = 0; s < q; s++) out[s] = std::max(out[s], a.val[e] + vb[s ^ a.sym[e]]);
      for (int e = 0; e < b.len; e++)
        for (int s = 0; s < q; s++) out[s] = std::max(out[s], va[s ^ b.sym[e]] + b.val[e]);
    }
    for (int s = 0; s < q; s++) out[s] = std::max<i64>(out[s] - vmax, 0);
  }

  void ecn_exact(const Msg& a, const Msg& b, Msg& out) const {
    i64 values[Q_MAX];
    exact_values(a, b, values);
    Entry all[Q_MAX];
    i64 least = values[0];
    for (int s = 0; s < q; s++) {
      all[s] = {s, values[s]};
      least = std::min(least, values[s]);
    }
    out.len = std::min(nm, q);
    int ranked = std::min(nm + 1, q);
    std::partial_sort(all, all + ranked, all + q, value_before);
    for (int e = 0; e < out.len; e++) {
      out.sym[e] = all[e].sym;
      out.val[e] = all[e].val;
    }
    out.floor = out.len < q ? all[out.len].val : least;
    if (opt.floor_mode == FLOOR_LAST_MINUS && out.len < q)
      out.floor = std::max(all[out.len - 1].val - opt.floor_delta, least);
    out.bound = out.floor;
    out.has_bound = true;
  }

  void ecn(const Node& a_node, const Node& b_node, int start, Msg& out, std::vector<int>& steps) const {
    const Msg& a = a_node.msg;
    const Msg& b = b_node.msg;
    steps.clear();
    if (opt.ecn_exact) {
      ecn_exact(a, b, out);
      steps.assign(out.len, start);
      return;
    }

    i64 bound = std::max(a.val[0] + b.bound_value(), a.bound_value() + b.val[0]) - vmax;
    int rows = int(opt.bubble_rows);
    int count = rows + int(opt.bubble_cols);
    int bi[16], bj[16];
    for (int n = 0; n < count; n++) {
      bi[n] = n < rows ? n : rows;
      bj[n] = n < rows ? 0 : n - rows;
    }

    bool seen[Q_MAX] = {};
    out.len = 0;
    int total_steps = nm + 2 + int(opt.extra_steps);
    for (int t = 0; t < total_steps; t++) {
      int step = start + t;

      // Pop the best visible candidate
      int best = -1;
      i64 best_sum = 0;
      for (int n = 0; n < count; n++) {
        int i = bi[n], j = bj[n];
        if (i < a.len && j < b.len && a_node.vis[i] <= step && b_node.vis[j] <= step) {
          i64 total = a.val[i] + b.val[j];
          if (best < 0 || total > best_sum) {
            best = n;
            best_sum = total;
          }
        }
      }
      if (best < 0) continue;
      int i = bi[best], j = bj[best];
      if (best < rows)
        bj[best]++;
      else
        bi[best]++;

      // Exact duplicate removal and the output cap
      int sym = a.sym[i] ^ b.sym[j];
      if (seen[sym] || out.len == nm) continue;
      seen[sym] = true;
      out.sym[out.len] = sym;
      out.val[out.len] = std::max(best_sum - vmax, bound);
      out.len++;
      steps.push_back(step);
    }

    i64 smallest = out.val[0];
    for (int e = 1; e < out.len; e++) smallest = std::min(smallest, out.val[e]);
    switch (opt.floor_mode) {
      case FLOOR_EXACT: {
        i64 values[Q_MAX];
        exact_values(a, b, values);
        i64 best_unlisted = INT64_MIN;
        for (int s = 0; s < q; s++)
          if (!seen[s]) best_unlisted = std::max(best_unlisted, values[s]);
        out.floor = best_unlisted == INT64_MIN ? smallest : std::min(best_unlisted, smallest);
        break;
      }
      case FLOOR_LAST_MINUS:
        out.floor = std::max(smallest - opt.floor_delta, bound);
        break;
      case FLOOR_FULL_MINUS:
        out.floor = out.len == nm ? std::max(smallest - opt.floor_delta, bound) : bound;
        break;
      default:
        out.floor = out.len == nm ? smallest : bound;
    }
    out.bound = bound;
    out.has_bound = true;
  }

  void combine(const Node& x, const Node& y, Node& out) const {
    out.level = 1 + std::max(x.level, y.level);
    std::vector<int> steps;
    ecn(x, y, out.level * ECN_LAG, out.msg, steps);
    out.vis.resize(steps.size());
    for (size_t e = 0; e < steps.size(); e++) out.vis[e] = steps[e] + ECN_VIS;
  }

  i64 scale_value(i64 value) const { return vmax - (((vmax - value) * opt.scale) >> SCALE_FRAC); }

  void cnu(const std::vector<Msg>& lists, std::vector<Msg>& outputs) const {
    int dc = int(lists.size());
    std::vector<Node> inputs(dc);
    for (int k = 0; k < dc; k++) {
      inputs[k].msg = lists[k];
      inputs[k].vis.assign(lists[k].len, 0);
      inputs[k].level = -1;
    }

    // Forward and backward chains
    std::vector<Node> forward(dc), backward(dc);
    forward[0] = inputs[0];
    for (int k = 1; k < dc - 1; k++) combine(forward[k - 1], inputs[k], forward[k]);
    backward[dc - 1] = inputs[dc - 1];
    for (int k = dc - 2; k >= 1; k--) combine(backward[k + 1], inputs[k], backward[k]);

    // Merges and scaling
    outputs.resize(dc);
    std::vector<Node> merged(dc);
    for (int k = 1; k < dc - 1; k++) combine(forward[k - 1], backward[k + 1], merged[k]);
    for (int k = 0; k < dc; k++) {
      const Msg& src = k == 0 ? backward[1].msg : k == dc - 1 ? forward[dc - 2].msg : merged[k].msg;
      Msg& dst = outputs[k];
      dst.len = src.len;
      for (int e = 0; e < src.len; e++) {
        dst.sym[e] = src.sym[e];
        dst.val[e] = scale_value(src.val[e]);
      }
      dst.floor = scale_value(src.floor);
      dst.has_bound = false;
    }
  }

  // VNU back

  int vnu_back(const Msg& ext, const Msg& cnu_out, int hinv, Msg& post, Msg& new_msg) const {
    new_msg.len = cnu_out.len;
    for (int e = 0; e < cnu_out.len; e++) {
      new_msg.sym[e] = mul(hinv, cnu_out.sym[e]);
      new_msg.val[e] = cnu_out.val[e];
    }
    new_msg.floor = cnu_out.floor;
    new_msg.has_bound = false;

    // Union of both lists
    Entry uni[2 * Q_MAX];
    int count = 0;
    bool in_ext[Q_MAX] = {};
    for (int e = 0; e < ext.len; e++) {
      in_ext[ext.sym[e]] = true;
      uni[count++] = {ext.sym[e], ext.val[e] + value_in(new_msg, ext.sym[e])};
    }
    for (int e = 0; e < new_msg.len; e++)
      if (!in_ext[new_msg.sym[e]]) uni[count++] = {new_msg.sym[e], ext.floor + new_msg.val[e]};
    std::sort(uni, uni + count, value_before);
    int kept = std::min(count, nm);

    i64 raw_floor = ext.floor + new_msg.floor;
    if (opt.post_floor_mode == POST_FLOOR_DROPPED && count > kept) raw_floor = std::max(raw_floor, uni[kept].val);
    if (opt.post_floor_mode == POST_FLOOR_KEPT_MINUS && count > kept)
      raw_floor = std::max(raw_floor, uni[kept - 1].val - opt.post_floor_delta);
    if (opt.post_floor_mode == POST_FLOOR_SUM_MINUS) raw_floor -= opt.post_floor_delta;
    i64 shift = vmax - uni[0].val;
    post.len = kept;
    for (int e = 0; e < kept; e++) {
      post.sym[e] = uni[e].sym;
      post.val[e] = std::max<i64>(uni[e].val + shift, 0);
    }
    post.floor = std::max<i64>(raw_floor + shift, 0);
    post.has_bound = false;
    return post.floor == vmax ? 0 : post.sym[0];
  }

  bool row_satisfied(int row, const std::vector<int>& decisions) const {
    int total = 0;
    for (i64 e = code.row_start[row]; e < code.row_start[row + 1]; e++)
      total ^= mul(int(code.h[e]), decisions[code.cols[e]]);
    return total == 0;
  }
};

void store(const Msg& msg, int cap, i64* out) {
  // Layout: length, floor, then cap (symbol, value) pairs
  out[0] = msg.len;
  out[1] = msg.floor;
  for (int e = 0; e < cap; e++) {
    out[2 + 2 * e] = e < msg.len ? msg.sym[e] : 0;
    out[3 + 2 * e] = e < msg.len ? msg.val[e] : 0;
  }
}

void load(const i64* in, Msg& msg) {
  msg.len = int(in[0]);
  msg.floor = in[1];
  msg.has_bound = false;
  for (int e = 0; e < msg.len; e++) {
    msg.sym[e] = int(in[2 + 2 * e]);
    msg.val[e] = in[3 + 2 * e];
  }
}

int decode_from(const IrbCode* code, Decoder& dec, std::vector<Msg>& chan, std::vector<int>& decisions,
                int max_iter, i64* decisions_out, i64* converged_out, i64* weight_out, i64* post_out,
                i64* msg_out) {
  int q = int(code->q);
  int n = int(code->n);
  int m = int(code->m);
  int cap = std::min(dec.nm, q);
  std::vector<Msg> posterior(n);
  std::vector<bool> touched(n, false);

  i64 edges = code->row_start[m];
  std::vector<Msg> old(edges);
  std::vector<bool> has_old(edges, false);

  std::vector<Msg> truncs, exts, outs;
  int run = 0;
  bool converged = false;
  int iterations = 0;
  for (int iteration = 1; iteration <= max_iter && !converged; iteration++) {
    for (int row = 0; row < m; row++) {
      iterations = iteration;
      i64 first = code->row_start[row];
      int dc = int(code->row_start[row + 1] - first);

      // VNU front
      truncs.resize(dc);
      exts.resize(dc);
      for (int lane = 0; lane < dc; lane++) {
        int col = int(code->cols[first + lane]);
        const Msg& post = touched[col] ? posterior[col] : chan[col];
        dec.vnu_front(post, has_old[first + lane] ? &old[first + lane] : nullptr,
                      int(code->h[first + lane]), truncs[lane], exts[lane]);
      }

      dec.cnu(truncs, outs);

      // VNU back and write-back
      bool changed = false;
      for (int lane = 0; lane < dc; lane++) {
        int col = int(code->cols[first + lane]);
        int decision = dec.vnu_back(exts[lane], outs[lane], int(code->hinv[first + lane]), posterior[col],
                                    old[first + lane]);
        touched[col] = true;
        has_old[first + lane] = true;
        changed |= decision != decisions[col];
        decisions[col] = decision;
      }

      // Stop rule
      if (changed || !dec.row_satisfied(row, decisions))
        run = 0;
      else
        run++;
      if (run == m) {
        converged = true;
        break;
      }
    }
  }

  int weight = 0;
  for (int row = 0; row < m; row++) weight += dec.row_satisfied(row, decisions) ? 0 : 1;
  for (int j = 0; j < n; j++) decisions_out[j] = decisions[j];
  *converged_out = converged;
  *weight_out = weight;
  if (post_out)
    for (int j = 0; j < n; j++) store(touched[j] ? posterior[j] : chan[j], cap, post_out + j * (2 + 2 * cap));
  if (msg_out)
    for (i64 e = 0; e < edges; e++) {
      Msg none{};
      store(has_old[e] ? old[e] : none, cap, msg_out + e * (2 + 2 * cap));
    }
  return iterations;
}

}  // namespace

extern "C" {

// Returns the iterations used. Final posteriors and messages go to post_out and msg_out when given.
int irb_decode(const IrbCode* code, const IrbOptions* opt, const i64* sums, const i64* counts,
               const i64* shortened, int max_iter, i64* decisions_out, i64* converged_out,
               i64* weight_out, i64* hard_out, i64* post_out, i64* msg_out) {
  Decoder dec(*code, *opt);
  int n = int(code->n);
  int bits = log2_of(int(code->q));

  // Channel lists and hard decisions
  std::vector<Msg> chan(n);
  std::vector<int> decisions(n);
  for (int j = 0; j < n; j++) {
    decisions[j] = dec.chan_list(sums + j * bits, counts[j], shortened[j] != 0, chan[j]);
    if (hard_out) hard_out[j] = decisions[j];
  }
  return decode_from(code, dec, chan, decisions, max_iter, decisions_out, converged_out, weight_out, post_out,
                     msg_out);
}

// The same from channel lists made outside (QAM demapping), in store's layout, and their hard decisions
int irb_decode_lists(const IrbCode* code, const IrbOptions* opt, const i64* lists, const i64* hard, int max_iter,
                     i64* decisions_out, i64* converged_out, i64* weight_out, i64* post_out, i64* msg_out) {
  Decoder dec(*code, *opt);
  int n = int(code->n);
  int cap = std::min(dec.nm, int(code->q));
  std::vector<Msg> chan(n);
  std::vector<int> decisions(n);
  for (int j = 0; j < n; j++) {
    load(lists + j * (2 + 2 * cap), chan[j]);
    decisions[j] = int(hard[j]);
  }
  return decode_from(code, dec, chan, decisions, max_iter, decisions_out, converged_out, weight_out, post_out,
                     msg_out);
}
}
