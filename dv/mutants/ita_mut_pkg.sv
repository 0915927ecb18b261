// ita_mut_pkg: the run-time choice of make mutants (dv/mutants/run_mutants.sh). In the copy of
// the repository that the runner builds, each line of the mutant table holds both its old and
// its new text, and ita_mut_on(<row>) selects the new text in a run with +MUTANT=<row>; a run
// without the plusarg (row 0) keeps every old text. Only the runner's copy lists this file.
package ita_mut_pkg;

  function automatic int unsigned ita_mut_read();
    int unsigned row;
    if (!$value$plusargs("MUTANT=%d", row)) row = 0;
    return row;
  endfunction

  int unsigned ita_mut_row = ita_mut_read();

  function automatic logic ita_mut_on(int unsigned row);
    return ita_mut_row == row;
  endfunction

endpackage
