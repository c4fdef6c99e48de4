// One SHA-256 round and one message schedule step. The sum h + K + W comes
// from a register loaded in the previous round, so each of the new a and e is
// a carry-save tree followed by a single carry-propagate add.
module cbg_sha_round
  import cbg_sha_pkg::*;
(
    input  state_t  state,
    input  word_t   hkw,
    input  window_t window,
    input  word_t   next_constant,
    output state_t  state_next,
    output word_t   hkw_next,
    output window_t window_next
);

  word_t       sigma_e;
  word_t       sigma_a;
  word_t       choice;
  word_t       vote;
  carry_save_t temp1;
  carry_save_t new_e;
  carry_save_t partial_a;
  carry_save_t new_a;
  word_t       schedule_word;

  // Round functions
  assign sigma_e = big_sigma1(state.e);
  assign sigma_a = big_sigma0(state.a);
  assign choice = choose(state.e, state.f, state.g);
  assign vote = majority(state.a, state.b, state.c);

  // T1 and the new e and a in carry-save form
  assign temp1 = compress(hkw, sigma_e, choice);
  assign new_e = compress(temp1.sum, temp1.carry, state.d);
  assign partial_a = compress(temp1.sum, sigma_a, vote);
  assign new_a = compress(partial_a.sum, partial_a.carry, temp1.carry);

  always_comb begin
    state_next   = state;
    state_next.a = new_a.sum + new_a.carry;
    state_next.b = state.a;
    state_next.c = state.b;
    state_next.d = state.c;
    state_next.e = new_e.sum + new_e.carry;
    state_next.f = state.e;
    state_next.g = state.f;
    state_next.h = state.g;
  end

  // Next round's h + K + W, where that h is this round's g
  always_comb begin
    carry_save_t next_sum;
    next_sum = compress(state.g, next_constant, window[1]);
    hkw_next = next_sum.sum + next_sum.carry;
  end

  // Schedule window shift
  assign schedule_word = add4(
      small_sigma1(window[14]), window[9], small_sigma0(window[1]), window[0]
  );

  always_comb begin
    for (int k = 0; k < int'(WindowWords) - 1; k++) begin
      window_next[k] = window[k+1];
    end
    window_next[WindowWords-1] = schedule_word;
  end

endmodule
