// First-scrambling chip pick shared by the code constructor and the result unit
package cmr_pbch_chip_pkg;
  import cmr_pkg::*;
  import cmr_pbch_pkg::*;

  localparam int unsigned PBCH_POS_W = $clog2(PBCH_A);

  // Chip c(v' M + j) of CRC-input position m, 0 where m is not scrambled. With m
  // a constant, every index below is a constant too, so the pick is an 8:1
  // multiplexer on the L_max group and v'.
  function automatic logic scrambling_chip(logic [PBCH_CHIPS-1:0] chips, logic group,
                                           logic [1:0] v_prime, logic [PBCH_POS_W-1:0] m);
    logic [1:0][3:0] choice;
    int unsigned index;
    for (int g = 0; g < 2; g++) begin
      for (int v = 0; v < 4; v++) begin
        index = v * int'(PBCH_M[g]) + int'(PBCH_SCR_J[g][m]);
        choice[g][v] = PBCH_SCR_MASK[g][m] && (index < PBCH_CHIPS) && chips[index];
      end
    end
    return choice[group][v_prime];
  endfunction

endpackage
