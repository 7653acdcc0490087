// Macro choice of the RAM wrappers. The including module defines MACRO_COUNT,
// NO_MACRO and the functions macro_words and macro_bits for its macro table,
// and includes hsl_defs.vh.

// Cost is the macro area in bits after tiling, and a tie goes to the
// earlier (larger) macro so fewer instances are placed.
function integer pick_macro;
  input integer depth;
  input integer width;
  integer index;
  integer cost;
  integer best_cost;
  begin
    pick_macro = NO_MACRO;
    best_cost  = 0;
    if (depth * width > HSL_RAM_FLOP_BITS) begin
      for (index = 0; index < MACRO_COUNT; index = index + 1) begin
        cost = ((depth + macro_words(index) - 1) / macro_words(index)) *
            ((width + macro_bits(index) - 1) / macro_bits(index)) * macro_words(index) *
            macro_bits(index);
        if (pick_macro == NO_MACRO || cost < best_cost) begin
          pick_macro = index;
          best_cost  = cost;
        end
      end
    end
  end
endfunction
