// Receive reorder reference model

package ror_model_pkg;

  import clm_pkg::*;

  localparam int SPACE = 4096;
  localparam int HALF = 2048;
  localparam int WINDOW = 64;

  typedef enum int {
    SLOT_EMPTY,
    SLOT_PENDING,
    SLOT_DONE
  } slot_state_e;

  typedef struct {
    int          sn;
    int          buf_index;
    int          length;
    rx_status_e  status;
    bit          checked;
    bit          key_id;
    logic [47:0] pn;
    logic [3:0]  key_gen;
    phy_rate_t   rate;
    logic [7:0]  rssi;
    logic [31:0] tsf_low;
    int          station;
    int          tid;
  } record_t;

  typedef struct {
    bit          valid;
    int          start;
    int          head;
    int          win;
    bit          acked[SPACE];
    slot_state_e slot_state[WINDOW];
    int          slot_sn[WINDOW];
    record_t     slot_record[WINDOW];
    int          mark;
    int          timeout;
    int          station;
    int          tid;
    bit          released_any;
    int          released_last;
    int          gen;
    bit          orphan[WINDOW];
    record_t     orphan_record[WINDOW];
    int          orphan_from;
  } session_t;

  typedef struct {
    int      session;
    int      station;
    int      tid;
    record_t record;
  } release_t;

  function automatic int sn_diff(int a, int b);
    return (a - b + SPACE) % SPACE;
  endfunction

  // Sequential model of the scoreboard and the reorder buffer of every session
  class ror_model;
    session_t sessions    [];
    int       error_count;

    function new(int count);
      sessions = new[count];
      reset();
    endfunction

    function void reset();
      foreach (sessions[s]) begin
        sessions[s].valid = 0;
        sessions[s].gen = 0;
        foreach (sessions[s].orphan[k]) sessions[s].orphan[k] = 0;
      end
    endfunction

    function void fail(string text);
      error_count++;
      $display("ERROR model: %s", text);
    endfunction

    function bit head_behind(int s);
      int lag;
      lag = sn_diff(sessions[s].start, sessions[s].head);
      return (lag != 0) && (lag < HALF);
    endfunction

    function bit buffer_empty(int s);
      foreach (sessions[s].slot_state[k]) begin
        if (sessions[s].slot_state[k] != SLOT_EMPTY) return 0;
      end
      return 1;
    endfunction

    // Forget acknowledgements of SNs that leave the window
    function void move_start(int s, int new_start);
      while (sessions[s].start != new_start) begin
        sessions[s].acked[sessions[s].start] = 0;
        sessions[s].start = (sessions[s].start + 1) % SPACE;
      end
    endfunction

    function bit lag_allows(int s, int new_start);
      if (!head_behind(s)) return 1;
      return sn_diff(
          sessions[s].start, sessions[s].head
      ) + sn_diff(
          new_start, sessions[s].start
      ) < HALF;
    endfunction

    function bit any_orphan(int s);
      foreach (sessions[s].orphan[k]) begin
        if (sessions[s].orphan[k]) return 1;
      end
      return 0;
    endfunction

    // Slots of the ended setup whose drain result came are released first
    function void setup(int s, rx_sess_entry_t entry, int now);
      if (sessions[s].valid) begin
        if (!any_orphan(s)) sessions[s].orphan_from = sessions[s].head % WINDOW;
        foreach (sessions[s].slot_state[k]) begin
          if (sessions[s].slot_state[k] == SLOT_DONE) begin
            sessions[s].orphan[k] = 1;
            sessions[s].orphan_record[k] = sessions[s].slot_record[k];
          end
        end
      end
      sessions[s].valid = entry.valid;
      sessions[s].gen = (sessions[s].gen + 1) % 16;
      sessions[s].win = (entry.win_size == 0) ? 1 : (entry.win_size > WINDOW) ? WINDOW :
          int'(entry.win_size);
      sessions[s].start = entry.ssn;
      sessions[s].head = entry.ssn;
      foreach (sessions[s].acked[i]) sessions[s].acked[i] = 0;
      foreach (sessions[s].slot_state[k]) sessions[s].slot_state[k] = SLOT_EMPTY;
      sessions[s].mark = now;
      sessions[s].timeout = entry.hole_timeout_us;
      sessions[s].station = entry.station;
      sessions[s].tid = entry.tid;
      sessions[s].released_any = 0;
    endfunction

    // Offer or commit: classify, and act only on a commit
    function ror_answer_e classify(int s, int sn, bit commit, int now);
      int distance;
      int new_start;
      int slot;
      bit was_empty;
      if (!sessions[s].valid) return ROR_OLD;
      distance = sn_diff(sn, sessions[s].start);
      if (distance >= HALF) return ROR_OLD;
      new_start = sessions[s].start;
      if (distance >= sessions[s].win) begin
        new_start = sn_diff(sn, sessions[s].win - 1);
        if (!lag_allows(s, new_start)) return ROR_REFUSE;
      end
      if (commit) move_start(s, new_start);
      if ((distance < sessions[s].win) && sessions[s].acked[sn]) return ROR_DUPLICATE;
      // Slots are indexed modulo 64 whatever the window, so the head limit stays at 64
      if (sn_diff(sn, sessions[s].head) >= WINDOW) return ROR_REFUSE;
      if (sessions[s].orphan[sn%WINDOW]) return ROR_REFUSE;
      if (!commit) return ROR_STORE;

      slot = sn % WINDOW;
      if (sessions[s].slot_state[slot] != SLOT_EMPTY)
        fail($sformatf("session %0d SN %0d stored into a held slot", s, sn));
      was_empty = buffer_empty(s);
      sessions[s].acked[sn] = 1;
      sessions[s].slot_state[slot] = SLOT_PENDING;
      sessions[s].slot_sn[slot] = sn;
      if (was_empty) sessions[s].mark = now;
      return ROR_STORE;
    endfunction

    function ror_answer_e bar(int s, int ssn);
      int distance;
      if (!sessions[s].valid) return ROR_OLD;
      distance = sn_diff(ssn, sessions[s].start);
      if ((distance == 0) || (distance >= HALF) || !lag_allows(s, ssn)) return ROR_OLD;
      move_start(s, ssn);
      return ROR_STORE;
    endfunction

    // A result of an earlier setup touches no slot; returns 1 for such a result
    function bit drain(int s, record_t record, int gen);
      int slot;
      slot = record.sn % WINDOW;
      if (!sessions[s].valid || (gen != sessions[s].gen)) return 1;
      if ((sessions[s].slot_state[slot] == SLOT_PENDING) && (sessions[s].slot_sn[slot] == record.sn)) begin
        sessions[s].slot_state[slot]  = SLOT_DONE;
        sessions[s].slot_record[slot] = record;
      end
      return 0;
    endfunction

    // One release step: release the head, or pass empty slots up to WinStartR
    function bit release_step(int s, int now, output release_t out);
      int slot;
      for (int k = 0; k < WINDOW; k++) begin
        slot = (sessions[s].orphan_from + k) % WINDOW;
        if (sessions[s].orphan[slot]) begin
          // An MPDU of an earlier setup leaves with its own station and TID
          out.session = s;
          out.station = sessions[s].orphan_record[slot].station;
          out.tid = sessions[s].orphan_record[slot].tid;
          out.record = sessions[s].orphan_record[slot];
          sessions[s].orphan[slot] = 0;
          return 1;
        end
      end
      if (!sessions[s].valid) return 0;
      slot = sessions[s].head % WINDOW;
      if (sessions[s].slot_state[slot] == SLOT_DONE) begin
        if (sessions[s].slot_sn[slot] != sessions[s].head) fail("head slot holds another SN");
        if (sessions[s].released_any && !(sn_diff(
                sessions[s].head, sessions[s].released_last
            ) inside {[1 : HALF - 1]}))
          fail($sformatf("session %0d released SN %0d out of order", s, sessions[s].head));
        out.session = s;
        out.station = sessions[s].station;
        out.tid = sessions[s].tid;
        out.record = sessions[s].slot_record[slot];
        sessions[s].released_any = 1;
        sessions[s].released_last = sessions[s].head;
        sessions[s].slot_state[slot] = SLOT_EMPTY;
        sessions[s].head = (sessions[s].head + 1) % SPACE;
        sessions[s].mark = now;
        return 1;
      end
      if ((sessions[s].slot_state[slot] == SLOT_EMPTY) && head_behind(s)) begin
        while ((sessions[s].slot_state[sessions[s].head % WINDOW] == SLOT_EMPTY) &&
               (sessions[s].head != sessions[s].start)) begin
          sessions[s].head = (sessions[s].head + 1) % SPACE;
        end
        sessions[s].mark = now;
      end
      return 0;
    endfunction

    // Hole timeout: pass the hole, then move WinStartR up to the head
    function void sweep(int s, int now);
      int ahead;
      if (!sessions[s].valid || (sessions[s].timeout == 0)) return;
      if (sessions[s].slot_state[sessions[s].head%WINDOW] != SLOT_EMPTY) return;
      if (head_behind(s) || buffer_empty(s)) return;
      if (((now - sessions[s].mark + 65536) % 65536) < sessions[s].timeout) return;
      while (sessions[s].slot_state[sessions[s].head%WINDOW] == SLOT_EMPTY) begin
        sessions[s].head = (sessions[s].head + 1) % SPACE;
      end
      ahead = sn_diff(sessions[s].head, sessions[s].start);
      if ((ahead != 0) && (ahead <= WINDOW)) move_start(s, sessions[s].head);
      sessions[s].mark = now;
    endfunction

    function logic [63:0] bitmap(int s);
      logic [63:0] bits;
      bits = '0;
      if (!sessions[s].valid) return bits;
      for (int i = 0; i < WINDOW; i++) begin
        bits[i] = sessions[s].acked[(sessions[s].start+i)%SPACE];
      end
      return bits;
    endfunction

    // Session entry as read back, WinStartR in the SSN field
    function rx_sess_entry_t entry(int s, bit in_range);
      rx_sess_entry_t e;
      e = '0;
      if (!in_range || !sessions[s].valid) return e;
      e.valid = 1'b1;
      e.station = STA_W'(sessions[s].station);
      e.tid = TID_W'(sessions[s].tid);
      e.win_size = 7'(sessions[s].win);
      e.ssn = SN_W'(sessions[s].start);
      e.hole_timeout_us = 16'(sessions[s].timeout);
      return e;
    endfunction

    function bit releasable(int s);
      int slot;
      if (any_orphan(s)) return 1;
      if (!sessions[s].valid) return 0;
      slot = sessions[s].head % WINDOW;
      return (sessions[s].slot_state[slot] == SLOT_DONE) ||
             ((sessions[s].slot_state[slot] == SLOT_EMPTY) && head_behind(
          s
      ));
    endfunction

    function int held_count(int s);
      int count;
      count = 0;
      foreach (sessions[s].slot_state[k]) begin
        if (sessions[s].slot_state[k] != SLOT_EMPTY) count++;
      end
      return count;
    endfunction
  endclass

endpackage
