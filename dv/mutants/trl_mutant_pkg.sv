// Mutant select of make mutants, compiled into its scratch copy only: +MUTANT=<n>, 0 is the design.
package trl_mutant_pkg;
  int active = select();
  function automatic int select();
    int n;
    if (!$value$plusargs("MUTANT=%d", n)) n = 0;
    return n;
  endfunction
endpackage
