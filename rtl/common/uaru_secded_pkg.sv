// Bit layout of the extended Hamming SECDED code used by every table word.
package uaru_secded_pkg;

  // Codeword position (1-based) of data bit index. Powers of two hold the
  // Hamming check bits, and data bits fill the other positions in order. The
  // closed form keeps elaboration free of long loops, which Yosys limits.
  function automatic int unsigned data_position(input int unsigned index);
    return index + 1 + $clog2(index + 2 + $clog2(index + 2));
  endfunction

endpackage
