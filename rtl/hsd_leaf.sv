// Leaf processor: ML and counter-hypothesis updates at a leaf.
module hsd_leaf
  import hsd_pkg::*;
();
endmodule
