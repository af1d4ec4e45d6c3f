// Reference discriminator, written from the calibration word layout of the specification
package disc_ref_pkg;

  localparam int unsigned WORDS = 4;

  // Writable bits of each calibration word
  localparam logic [31:0] WRITABLE[WORDS] = '{
      32'h0FFF_0FFF,
      32'h0FFF_FFFF,
      32'h0FFF_0FFF,
      32'hFFFF_FFFF
  };

  typedef logic [31:0] cal_words_t[WORDS];

  typedef struct {
    int     state;
    bit     feedback;
    longint f0;
    longint f1;
  } verdict_t;

  // Two's complement field of a word
  function automatic longint field(input logic [31:0] word, input int lsb, input int width);
    longint value;
    value = longint'((64'(word) >> lsb) & ((64'd1 << width) - 1));
    if (value >= (longint'(1) << (width - 1))) value -= longint'(1) << width;
    return value;
  endfunction

  function automatic verdict_t discriminate(input cal_words_t words, input longint i_value,
                                            input longint q_value);
    verdict_t verdict;
    longint   a0;
    longint   b0;
    longint   c0;
    longint   a1;
    longint   b1;
    longint   c1;
    a0         = field(words[0], 0, 12);
    b0         = field(words[0], 16, 12);
    c0         = field(words[1], 0, 28);
    a1         = field(words[2], 0, 12);
    b1         = field(words[2], 16, 12);
    c1         = field(words[3], 0, 28);
    verdict.f0 = a0 * i_value + b0 * q_value + c0;
    verdict.f1 = a1 * i_value + b1 * q_value + c1;
    if (words[3][28] && verdict.f1 >= 0) verdict.state = 2;
    else if (verdict.f0 >= 0) verdict.state = 1;
    else verdict.state = 0;
    verdict.feedback = words[3][29+verdict.state];
    return verdict;
  endfunction

  // The discriminants must fit 29-bit two's complement for the hardware to be exact
  function automatic bit fits_disc(input longint value);
    return value >= -(longint'(1) << 28) && value < (longint'(1) << 28);
  endfunction

endpackage
