// =============================================================================
// trellis_model_pkg.sv : reference Viterbi decoder and stimulus
// =============================================================================

package trellis_model_pkg;
  import eru_pkg::*;
  import tb_util_pkg::*;

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int BRANCH_MAX = 2 * BM_MAX;
  localparam int FORWARD_DIR = 0;
  localparam int BACKWARD_DIR = 1;
  localparam int SPAN_FIRST = -HEAD;
  localparam int SPAN = BLOCK_SPAN;
  localparam int CONE_SPREAD = ((L_MAX + 1) / 2 + 1) * BRANCH_MAX;
  localparam int PAM4_TRELLIS_L_MAX = 2 * PAM4_L_MAX;
  localparam int PAM4_CONE_SPREAD = ((PAM4_TRELLIS_L_MAX + 1) / 2 + 1) * BM_MAX;

  // Kinds of branch metric a word is filled with
  typedef enum int {
    KIND_SYMBOL,
    KIND_UNIFORM,
    KIND_EQUAL,
    KIND_BINARY,
    KIND_PAIRS,
    KIND_WRAP,
    KIND_CONE,
    KIND_COUNT
  } kind_t;

  typedef enum int {
    ITEM_WORD,
    ITEM_IDLE,
    ITEM_RESET,
    ITEM_TEST_EN
  } item_kind_t;

  typedef struct {
    item_kind_t kind;
    kind_t      metric_kind;
    mode_t      mode;
    int         length;
    int         count;
  } plan_item_t;

  // ===========================================================================
  // Word under test
  // ===========================================================================

  class word_case;
    mode_t mode;
    int length;  // L in the symbols of the mode
    int l;  // trellis L
    int branch_max;
    kind_t kind;
    word_tag_t tag;
    int bm[DIRECTIONS][STEPS][WINDOWS];
    bm4_t [WINDOWS-1:0] rows[DIRECTIONS][STEPS];
    int final_metric[DIRECTIONS][STATES];
    int winner;
    logic [BLOCK_SYMBOLS-1:0] bits;

    // Coverage of the word
    int acs_ties;
    bit merge_tie;
    bit wrapped[DIRECTIONS];
    int max_spread[DIRECTIONS];

    function new(kind_t metric_kind, mode_t line_mode, int memory);
      longint unsigned raw = next_random_wide();
      kind       = metric_kind;
      mode       = line_mode;
      length     = memory;
      l          = (mode == MODE_PAM4) ? 2 * length : length;
      branch_max = (mode == MODE_PAM4) ? BM_MAX : BRANCH_MAX;
      tag        = raw[$bits(word_tag_t)-1:0];
      tag.valid  = 1'b1;
      tag.mode   = mode;
      tag.l      = l_t'(length);
      fill();
      decode();
      for (int i = 0; i < DIRECTIONS * STEPS * WINDOWS; i++) begin
        rows[i/(STEPS*WINDOWS)][(i/WINDOWS)%STEPS][i%WINDOWS] =
            bm4_t'(bm[i/(STEPS*WINDOWS)][(i/WINDOWS)%STEPS][i%WINDOWS]);
      end
    endfunction

    // =========================================================================
    // Spec indices
    // =========================================================================

    // Window and previous state of branch f into state s
    function int window_of(int direction, int s, int f);
      return (direction == FORWARD_DIR) ? 4 * s + f : f * (2 ** l) + s;
    endfunction

    function int previous_of(int direction, int s, int f);
      int w = window_of(direction, s, f);
      return (direction == FORWARD_DIR) ? w % (2 ** l) : w >> 2;
    endfunction

    // Symbol k of step j, relative to the first decided symbol of the block
    function int first_symbol(int direction, int j);
      return (direction == FORWARD_DIR) ? -HEAD + 2 * j : BLOCK_SYMBOLS + HEAD - 2 - 2 * j;
    endfunction

    // =========================================================================
    // Branch metrics
    // =========================================================================

    // A PAM4 window is the pattern of its one symbol, so its branch metric is
    // one symbol metric, with no pair sum.
    function void fill();
      int symbol_metric[SPAN][WINDOWS];
      int level;
      int pair_value[WINDOWS];

      // Windows past 2^(L+2) carry noise that must be ignored
      for (int i = 0; i < DIRECTIONS * STEPS * WINDOWS; i++) begin
        bm[i/(STEPS*WINDOWS)][(i/WINDOWS)%STEPS][i%WINDOWS] = pick(0, 2 ** BM4_W - 1);
      end

      case (kind)
        KIND_SYMBOL: begin
          foreach (symbol_metric[k, p]) symbol_metric[k][p] = pick(0, BM_MAX);
          for (int d = 0; d < DIRECTIONS; d++) begin
            for (int j = 0; j < STEPS; j++) begin
              int k = first_symbol(d, j) - SPAN_FIRST;
              for (int w = 0; w < 2 ** (l + 2); w++) begin
                if (mode == MODE_PAM4) bm[d][j][w] = symbol_metric[k/2][w];
                else bm[d][j][w] = symbol_metric[k+1][w>>1] + symbol_metric[k][w%(2**(l+1))];
              end
            end
          end
        end
        KIND_UNIFORM: fill_uniform(0, branch_max);
        KIND_EQUAL: begin
          case (pick(
              0, 2
          ))
            0: level = 0;
            1: level = branch_max;
            default: level = pick(0, branch_max);
          endcase
          fill_uniform(level, level);
        end
        KIND_BINARY: fill_uniform(0, 1);
        KIND_PAIRS: begin
          // Branches 0 and 1, and 2 and 3, of every state see one value
          for (int d = 0; d < DIRECTIONS; d++) begin
            for (int j = 0; j < STEPS; j++) begin
              foreach (pair_value[w]) pair_value[w] = pick(0, 3) * (branch_max / 3);
              for (int s = 0; s < 2 ** l; s++) begin
                for (int f = 0; f < 4; f++) begin
                  bm[d][j][window_of(d, s, f)] = pair_value[window_of(d, s, f&2)];
                end
              end
            end
          end
        end
        KIND_WRAP: begin
          // 14 steps of about 1,170 end near 2^14. PAM4 metrics stop at
          // 1,023, so its words run near the top instead and never wrap.
          level = pick(16384 / STEPS - 12, 16384 / STEPS + 4);
          if (level + 12 > branch_max) level = pick(branch_max - 24, branch_max - 12);
          fill_uniform(level, level + 12);
        end
        KIND_CONE: fill_cone();
        default: $fatal(1, "unknown metric kind %0d", kind);
      endcase

      for (int d = 0; d < DIRECTIONS; d++) begin
        for (int j = 0; j < STEPS; j++) begin
          for (int w = 0; w < 2 ** (l + 2); w++) begin
            if (bm[d][j][w] > branch_max) begin
              $fatal(1, "model branch metric %0d above %0d", bm[d][j][w], branch_max);
            end
          end
        end
      end
    endfunction

    function void fill_uniform(int low, int high);
      for (int d = 0; d < DIRECTIONS; d++) begin
        for (int j = 0; j < STEPS; j++) begin
          for (int w = 0; w < 2 ** (l + 2); w++) bm[d][j][w] = pick(low, high);
        end
      end
    endfunction

    // Full branch metrics on every window into the cone of state 0 for the
    // steps a state needs to reach every other, then one more full branch
    // into state 0 from its own heavy predecessor.
    function void fill_cone();
      int depth = (l + 1) / 2;
      bit cone[STATES];
      bit wider[STATES];

      fill_uniform(0, branch_max);
      for (int d = 0; d < DIRECTIONS; d++) begin
        for (int j = 0; j <= depth; j++) begin
          for (int w = 0; w < 2 ** (l + 2); w++) bm[d][j][w] = 0;
        end
        bm[d][depth][window_of(d, 0, 0)] = branch_max;

        foreach (cone[s]) cone[s] = (s == 0);
        for (int j = depth - 1; j >= 0; j--) begin
          foreach (wider[s]) wider[s] = 0;
          for (int s = 0; s < 2 ** l; s++) begin
            if (cone[s]) begin
              for (int f = 0; f < 4; f++) begin
                bm[d][j][window_of(d, s, f)] = branch_max;
                wider[previous_of(d, s, f)]  = 1;
              end
            end
          end
          cone = wider;
        end
      end
    endfunction

    // =========================================================================
    // Viterbi with traceback, true integers
    // =========================================================================

    function void decode();
      int metric    [    STATES];
      int next      [    STATES];
      int choice    [DIRECTIONS] [STEPS][STATES];
      int path_bits [      SPAN];
      int candidate;
      int best;
      int high;
      int low;
      int hits;
      int total     [    STATES];
      int s;
      int w;

      acs_ties = 0;
      for (int d = 0; d < DIRECTIONS; d++) begin
        max_spread[d] = 0;
        foreach (metric[i]) metric[i] = 0;
        for (int j = 0; j < STEPS; j++) begin
          for (int state = 0; state < 2 ** l; state++) begin
            best = 0;
            high = 0;
            for (int f = 0; f < 4; f++) begin
              candidate = metric[previous_of(d, state, f)] + bm[d][j][window_of(d, state, f)];
              if (f == 0 || candidate < best) begin
                best                = candidate;
                choice[d][j][state] = f;
              end
              if (f == 0 || candidate > high) high = candidate;
            end
            hits = 0;
            for (int f = 0; f < 4; f++) begin
              if (metric[previous_of(d, state, f)] + bm[d][j][window_of(d, state, f)] == best) begin
                hits++;
              end
            end
            if (hits > 1) acs_ties++;
            if (high - best > max_spread[d]) max_spread[d] = high - best;
            next[state] = best;
          end
          for (int state = 0; state < 2 ** l; state++) metric[state] = next[state];
        end

        high = 0;
        low  = metric[0];
        for (int state = 0; state < 2 ** l; state++) begin
          final_metric[d][state] = metric[state];
          if (metric[state] > high) high = metric[state];
          if (metric[state] < low) low = metric[state];
        end
        wrapped[d] = (low >> PM_W) != (high >> PM_W);
      end

      // Meeting point
      winner = 0;
      for (int state = 0; state < 2 ** l; state++) begin
        total[state] = final_metric[FORWARD_DIR][state] + final_metric[BACKWARD_DIR][state];
        if (total[state] < total[winner]) winner = state;
      end
      hits = 0;
      for (int state = 0; state < 2 ** l; state++) begin
        if (total[state] == total[winner]) hits++;
      end
      merge_tie = hits > 1;

      // Traceback in both directions, every window writing its own bits
      foreach (path_bits[i]) path_bits[i] = -1;
      for (int d = 0; d < DIRECTIONS; d++) begin
        s = winner;
        for (int j = STEPS - 1; j >= 0; j--) begin
          w = window_of(d, s, choice[d][j][s]);
          for (int i = 0; i < l + 2; i++) begin
            int k = first_symbol(d, j) - l + i - SPAN_FIRST;
            if (k >= 0 && k < SPAN) begin
              if (path_bits[k] >= 0 && path_bits[k] != ((w >> i) & 1)) begin
                $fatal(1, "model traceback disagrees at symbol %0d", k + SPAN_FIRST);
              end
              path_bits[k] = (w >> i) & 1;
            end
          end
          s = previous_of(d, s, choice[d][j][s]);
        end
      end
      for (int m = 0; m < BLOCK_SYMBOLS; m++) begin
        if (path_bits[m-SPAN_FIRST] < 0) $fatal(1, "model left symbol %0d open", m);
        bits[m] = path_bits[m-SPAN_FIRST][0];
      end
    endfunction
  endclass

endpackage
