// Helpers over the header entry vectors of the ingress unit.
package awl_ingress_pkg;

  // A function cannot take a width parameter, so the entry count is a parameter of this class,
  // which holds only static functions. Verilator expects a class in a file of its own name, and
  // this one belongs to the package.
  /* verilator lint_off DECLFILENAME */
  virtual class entry_vector #(
      parameter int ENTRIES = 40
  );
    localparam int ENTRY_W = $clog2(ENTRIES);

    // LOWEST SET BIT
    static function automatic logic [ENTRIES-1:0] lowest(input logic [ENTRIES-1:0] vector);
      logic [ENTRIES-1:0] first;
      logic               found;
      first = '0;
      found = 1'b0;
      for (int i = 0; i < ENTRIES; i++) begin
        if (vector[i] && !found) begin
          first[i] = 1'b1;
          found = 1'b1;
        end
      end
      return first;
    endfunction

    // INDEX OF A ONE-HOT VECTOR
    static function automatic logic [ENTRY_W-1:0] index_of(input logic [ENTRIES-1:0] one_hot);
      logic [ENTRY_W-1:0] index;
      index = '0;
      for (int i = 0; i < ENTRIES; i++) begin
        if (one_hot[i]) index |= ENTRY_W'(i);
      end
      return index;
    endfunction
  endclass
  /* verilator lint_on DECLFILENAME */

endpackage
