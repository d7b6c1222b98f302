// ============================================================================
// neighbor.cpp : link layer, sending neighbor and receiving neighbor per port
// ============================================================================
#include "neighbor.h"

#include <algorithm>

namespace tb {

// ----------------------------------------------------------------------------
// Link layer
// ----------------------------------------------------------------------------
void LinkModel::drive(uint64_t cycle) {
  int forced = pin ? pin(cycle) : -1;
  if (forced >= 0) {
    up = forced != 0;
    low_count_ = 0;
    high_count_ = 0;
    return;
  }
  if (hold_down || cycle < down_until) {
    up = false;
    low_count_ = 0;
    high_count_ = 0;
    return;
  }
  if (last_reset_) {
    low_count_ = 0;
    if (++high_count_ > react) up = false;
    return;
  }
  high_count_ = 0;
  if (!up && ++low_count_ >= train) up = true;
}

void LinkModel::update(bool rst_n, uint64_t cycle) {
  core_up_prev = core_up;
  if (!rst_n) {
    seen_low = false;
    core_up = false;
  } else if (!up) {
    seen_low = true;
    core_up = false;
  } else if (seen_low) {
    core_up = true;
  }
  if (core_up && !core_up_prev) up_since = cycle;
  if (!core_up && core_up_prev) down_since = cycle;
}

// ----------------------------------------------------------------------------
// Sending neighbor
// ----------------------------------------------------------------------------
void Sender::link_change(bool up) {
  field = -1;
  any_msg = false;
  if (up) {
    reserve = next_reserve;
    shared = next_shared;
    return;
  }
  for (int v = 0; v < kNumVcs; ++v) {
    if (active_[v]) {
      sb_->packet_sent(open_[v], port_, true);
      active_[v] = false;
    }
    cnt_[v] = 0;
    deficit_[v] = 0;
  }
  cnt_s_ = 0;
  deficit_s_ = 0;
}

void Sender::core_reset() {
  for (int v = 0; v < kNumVcs; ++v) {
    active_[v] = false;
    cnt_[v] = 0;
    deficit_[v] = 0;
  }
  cnt_s_ = 0;
  deficit_s_ = 0;
}

bool Sender::can_start(int vc) const {
  if (active_[vc] || queue[vc].empty()) return false;
  const TxPacket& p = queue[vc].front();
  if (hold && hold(p)) return false;
  if (p.force_pool >= 0) return true;
  int n = int(p.flits.size());
  return cnt_[vc] >= n || cnt_s_ >= n;
}

void Sender::start(int vc) {
  TxPacket p = std::move(queue[vc].front());
  queue[vc].pop_front();
  int n = int(p.flits.size());
  int pool;
  if (p.force_pool >= 0) {
    pool = p.force_pool;
    int& c = pool ? cnt_s_ : cnt_[vc];
    int& d = pool ? deficit_s_ : deficit_[vc];
    if (c < n) d += n - std::max(c, 0);
    c -= n;
  } else if (cnt_[vc] >= n) {
    pool = 0;
    cnt_[vc] -= n;
  } else {
    pool = 1;
    cnt_s_ -= n;
  }
  for (Flit& f : p.flits) {
    f.vc = uint8_t(vc);
    f.pool = pool;
  }
  p.vc = vc;
  p.sent = 0;
  open_[vc] = std::move(p);
  active_[vc] = true;
}

void Sender::drive(PortDrive& d, bool core_up) {
  d.in_valid = false;
  d.in.data[0] = rng_->u32();
  d.in.data[7] = rng_->u32();
  d.in.head = rng_->chance(0.5);
  d.in.tail = rng_->chance(0.5);
  d.in.vc = uint8_t(rng_->range(0, 7));
  if (raw) {
    d.in_valid = true;
    d.in = *raw;
    raw.reset();
    return;
  }
  if (!core_up || stop) return;
  if (gap > 0.0 && rng_->chance(gap)) return;

  // candidates: open packets and packets that can start
  int cand[kNumVcs];
  int nc = 0;
  for (int v = 0; v < kNumVcs; ++v)
    if ((active_[v] && g_cycle >= resume_[v]) || can_start(v)) cand[nc++] = v;
  if (nc == 0) return;
  int vc = cand[rng_->range(0, nc - 1)];
  if (!active_[vc]) start(vc);

  TxPacket& p = open_[vc];
  const Flit& f = p.flits[p.sent];
  d.in_valid = true;
  d.in = f;
  if (p.sent == 0 && f.head) {
    sb_->head_sent(p, port_);
    if (on_head) on_head(p);
  }
  sb_->flit_sent(port_, f);
  ++flits_sent;
  ++p.sent;
  if (p.pause_at >= 0 && p.sent == p.pause_at + 1)
    resume_[vc] = g_cycle + 1 + uint64_t(p.pause_len);
  else if (p.spread > 0 && p.sent <= p.pause_at)
    resume_[vc] = g_cycle + 1 + uint64_t(p.spread);
  if (p.sent == int(p.flits.size())) {
    sb_->packet_sent(p, port_, false);
    active_[vc] = false;
  }
}

void Sender::sense(const PortSense& s, bool core_up, bool core_up_prev) {
  if (!s.cr_valid) return;
  if (!core_up && !core_up_prev) {
    error("in %d: credit message while the port is down (vc %d pool %d count %d)", port_,
          s.cr_vc, s.cr_pool, s.cr_count);
    return;
  }
  if (!core_up) return;

  // count-0 messages: VC 0, pool 0, a new field, not before the interval
  if (s.cr_count == 0) {
    ++zero_msgs;
    if (s.cr_vc != 0 || s.cr_pool)
      error("in %d: count-0 message on vc %d pool %d", port_, s.cr_vc, s.cr_pool);
    if (s.cr_cong == field)
      error("in %d: count-0 message repeats the field %d", port_, field);
    if (any_msg && g_cycle - last_msg < uint64_t(cong_interval))
      error("in %d: count-0 message %llu cycles after the last message, interval %d", port_,
            (unsigned long long)(g_cycle - last_msg), cong_interval);
  }
  CongMsg m = {g_cycle, s.cr_count, s.cr_cong};
  field = s.cr_cong;
  last_msg = g_cycle;
  any_msg = true;
  if (log_cong) cong_log.push_back(m);
  if (on_cong) on_cong(m);

  credits_received += s.cr_count;
  if (s.cr_pool) {
    cnt_s_ += s.cr_count;
    if (cnt_s_ + deficit_s_ > shared)
      error("in %d: shared credits %d above the pool of %d", port_, cnt_s_ + deficit_s_, shared);
  } else {
    cnt_[s.cr_vc] += s.cr_count;
    if (cnt_[s.cr_vc] + deficit_[s.cr_vc] > reserve)
      error("in %d: vc %d reserve credits %d above R %d", port_, s.cr_vc,
            cnt_[s.cr_vc] + deficit_[s.cr_vc], reserve);
  }
}

bool Sender::idle() const {
  for (int v = 0; v < kNumVcs; ++v)
    if (active_[v] || !queue[v].empty()) return false;
  return true;
}

int Sender::open_count() const {
  int n = 0;
  for (int v = 0; v < kNumVcs; ++v) n += active_[v] ? 1 : 0;
  return n;
}

int Sender::queued() const {
  int n = 0;
  for (int v = 0; v < kNumVcs; ++v) n += int(queue[v].size()) + (active_[v] ? 1 : 0);
  return n;
}

bool Sender::credits_home() const {
  for (int v = 0; v < kNumVcs; ++v)
    if (cnt_[v] + deficit_[v] != reserve) return false;
  return cnt_s_ + deficit_s_ == shared;
}

// ----------------------------------------------------------------------------
// Receiving neighbor
// ----------------------------------------------------------------------------
void Receiver::link_change(bool up) {
  returns_.clear();
  held_.clear();
  stalled_ = false;
  for (int v = 0; v < kNumVcs; ++v) {
    occ_[v] = 0;
    ready_[v] = 0;
    given_[v] = 0;
    taken_[v] = 0;
  }
  occ_s_ = 0;
  ready_s_ = 0;
  given_s_ = 0;
  taken_s_ = 0;
  adv_pending_ = up && advertise;
  adv_at_ = g_cycle + uint64_t(rng_->range(0, adv_delay_max));
  // the core holds field 0 while the port is down
  cong_sent_ = 0;
}

void Receiver::core_reset() {
  link_change(false);
  held_.clear();
  stalled_ = false;
  cong_plan_.clear();
  cong = 0;
}

void Receiver::set_cong(int value, uint64_t delay) {
  cong_plan_.emplace_back(g_cycle + delay, value & 15);
}

// The link carries one message per cycle, so a message whose cycle is taken
// by an earlier scripted one moves to the next free cycle.
uint64_t Receiver::schedule(CrMsg m) {
  auto it = script.begin();
  while (it != script.end() && it->cycle <= m.cycle) {
    if (it->cycle == m.cycle) ++m.cycle;
    ++it;
  }
  script.insert(it, m);
  return m.cycle;
}

void Receiver::give_back(int n, uint64_t at) {
  while (n > 0 && !held_.empty()) {
    auto [vc, pool] = held_.front();
    int count = 0;
    while (n > 0 && count < 15 && !held_.empty() && held_.front() == std::make_pair(vc, pool)) {
      held_.pop_front();
      ++count;
      --n;
    }
    at = schedule({at, vc, pool, count, true}) + 1;
  }
}

void Receiver::advertise_now() {
  for (int v = 0; v < kNumVcs; ++v) ready_[v] += reserve;
  ready_s_ += shared;
}

void Receiver::drive(PortDrive& d, bool core_up) {
  while (!cong_plan_.empty() && cong_plan_.front().first <= g_cycle) {
    cong = cong_plan_.front().second;
    cong_plan_.pop_front();
  }
  drive_credits(d, core_up);
  if (core_up && !d.cr_valid && cong_zero_msgs && cong != cong_sent_ &&
      g_cycle - last_msg_at_ >= uint64_t(cong_interval)) {
    d.cr_valid = true;
    d.cr_vc = 0;
    d.cr_pool = false;
    d.cr_count = 0;
  }
  if (!d.cr_valid) return;
  d.cr_cong = uint8_t(cong);
  if (!core_up) return;
  if (cong != cong_sent_) cong_sent_at = g_cycle;
  cong_sent_ = cong;
  last_msg_at_ = g_cycle;
}

void Receiver::drive_credits(PortDrive& d, bool core_up) {
  // The random stall acts beside ready_fn, so a test can use both.
  bool ready = !ready_fn || ready_fn(g_cycle);
  bool stalled = rng_->chance(stall);
  d.out_ready = ready && !stalled;
  d.cr_valid = false;
  d.cr_vc = uint8_t(rng_->range(0, 7));
  d.cr_pool = rng_->chance(0.5);
  d.cr_count = uint8_t(rng_->range(0, 15));
  d.cr_cong = uint8_t(rng_->range(0, 15));

  // scripted messages go out at their cycle whatever the link state
  while (!script.empty() && script.front().cycle < g_cycle) {
    const CrMsg& m = script.front();
    error("out %d: scripted credit message of cycle %llu (vc %d pool %d count %d) not sent",
          port_, (unsigned long long)m.cycle, m.vc, m.pool, m.count);
    script.pop_front();
  }
  if (!script.empty() && script.front().cycle == g_cycle) {
    const CrMsg& m = script.front();
    d.cr_valid = true;
    d.cr_vc = uint8_t(m.vc);
    d.cr_pool = m.pool;
    d.cr_count = uint8_t(m.count);
    if (core_up) {
      if (m.pool)
        given_s_ += m.count;
      else
        given_[m.vc] += m.count;
      if (m.frees) {
        if (m.pool)
          occ_s_ -= m.count;
        else
          occ_[m.vc] -= m.count;
      }
    }
    script.pop_front();
    return;
  }
  if (!core_up) return;

  if (adv_pending_ && g_cycle >= adv_at_) {
    adv_pending_ = false;
    for (int v = 0; v < kNumVcs; ++v) ready_[v] += reserve;
    ready_s_ += shared;
  }
  if (!withhold) {
    while (!returns_.empty() && returns_.begin()->first <= g_cycle) {
      auto [vc, pool] = returns_.begin()->second;
      returns_.erase(returns_.begin());
      if (pool) {
        --occ_s_;
        ++ready_s_;
      } else {
        --occ_[vc];
        ++ready_[vc];
      }
    }
  }

  // one message per cycle
  int cand[kNumVcs + 1];
  int nc = 0;
  for (int v = 0; v < kNumVcs; ++v)
    if (ready_[v] > 0) cand[nc++] = v;
  if (ready_s_ > 0) cand[nc++] = kNumVcs;
  if (nc == 0) {
    if (zero_msg > 0.0 && rng_->chance(zero_msg)) {
      d.cr_valid = true;
      d.cr_count = 0;
    }
    return;
  }
  int pick = cand[rng_->range(0, nc - 1)];
  int& pending = (pick == kNumVcs) ? ready_s_ : ready_[pick];
  int count = std::min(pending, 15);
  if (count > 1 && rng_->chance(0.2)) count = rng_->range(1, count);
  pending -= count;
  d.cr_valid = true;
  d.cr_pool = (pick == kNumVcs);
  d.cr_vc = uint8_t(pick == kNumVcs ? rng_->range(0, 7) : pick);
  d.cr_count = uint8_t(count);
  if (pick == kNumVcs)
    given_s_ += count;
  else
    given_[pick] += count;
}

void Receiver::sense(const PortSense& s, const PortDrive& d, bool core_up) {
  // a flit offered and not taken holds until it is taken
  if (stalled_ && core_up) {
    const Flit& a = stalled_flit_;
    const Flit& b = s.out;
    if (!s.out_valid || a.data != b.data || a.vc != b.vc || a.head != b.head ||
        a.tail != b.tail || a.err != b.err || a.pool != b.pool)
      error("out %d: output flit changed while out_ready was low: was %s, now %s%s", port_,
            flit_str(a).c_str(), flit_str(b).c_str(), s.out_valid ? "" : " (out_valid low)");
  }
  stalled_ = core_up && s.out_valid && !d.out_ready;
  if (stalled_) stalled_flit_ = s.out;
  if (!(s.out_valid && d.out_ready)) return;
  if (!core_up) {
    ++flits_while_down;
    debug("out %d: flit moves while the port is down: %s id %u", port_, flit_str(s.out).c_str(),
          s.out.data[2]);
    return;
  }
  const Flit& f = s.out;
  ++flits_received;
  last_flit = g_cycle;
  if (f.pool) {
    ++taken_s_;
    if (++occ_s_ > shared)
      error("out %d: flit overflows the neighbor's shared pool of %d: %s", port_, shared,
            flit_str(f).c_str());
  } else {
    ++taken_[f.vc];
    if (++occ_[f.vc] > allocation(f.vc))
      error("out %d: flit overflows the neighbor's vc %d reserve of %d: %s", port_, f.vc,
            allocation(f.vc), flit_str(f).c_str());
  }
  if (manual) {
    held_.emplace_back(int(f.vc), int(f.pool));
  } else {
    uint64_t due = g_cycle + uint64_t(rng_->range(delay_min, delay_max));
    returns_.emplace(due, std::make_pair(int(f.vc), int(f.pool)));
  }
  if (on_flit) on_flit(f);
  sb_->flit_out(port_, f);
}

bool Receiver::quiet() const {
  if (adv_pending_ || !returns_.empty() || ready_s_ || !held_.empty()) return false;
  for (const CrMsg& m : script)
    if (m.frees) return false;
  for (int v = 0; v < kNumVcs; ++v)
    if (ready_[v]) return false;
  return true;
}

int Receiver::held() const {
  int n = occ_s_;
  for (int v = 0; v < kNumVcs; ++v) n += occ_[v];
  return n;
}

}  // namespace tb
