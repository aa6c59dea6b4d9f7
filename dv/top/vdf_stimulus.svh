class vdf_stimulus;

  localparam int SPECIAL_INF = 0;
  localparam int SPECIAL_QNAN = 1;
  localparam int SPECIAL_SNAN = 2;

  int exp_center [4];
  int exp_spread;

  function new();
    exp_spread = 4;
    recenter();
  endfunction

  // format facts
  static function int precision(logic [FMT_W-1:0] fmt);
    return fmt[1] ? DIGITS : DIGITS_D64;
  endfunction

  static function int bias(logic [FMT_W-1:0] fmt);
    return fmt[1] ? BIAS_D128 : BIAS_D64;
  endfunction

  static function int max_biased_exp(logic [FMT_W-1:0] fmt);
    return fmt[1] ? QMAX_D128 + BIAS_D128 : QMAX_D64 + BIAS_D64;
  endfunction

  static function int urange(int low, int high);
    if (high <= low) return low;
    return low + int'($urandom_range(high - low));
  endfunction

  static function bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // move the exponent centers, so that operands of one burst meet in the adder
  function void recenter();
    for (int f = 0; f < 4; f++) begin
      logic [FMT_W-1:0] fmt = FMT_W'(f);
      int top = max_biased_exp(fmt);
      case ($urandom_range(
          9
      ))
        0: exp_center[f] = urange(0, 40);
        1: exp_center[f] = top - urange(0, 40);
        default: exp_center[f] = bias(fmt) - 24 + urange(0, 30);
      endcase
    end
  endfunction

  // coefficients as BCD, digit i in bits 4i+3:4i
  static function coef_t random_digits(int count);
    coef_t bcd = '0;
    int style = $urandom_range(3);
    for (int i = 0; i < count; i++) begin
      logic [3:0] digit;
      case (style)
        0: digit = 4'(chance(70) ? 9 : $urandom_range(9));
        1: digit = 4'(chance(70) ? 0 : $urandom_range(9));
        default: digit = 4'($urandom_range(9));
      endcase
      bcd[4*i+:4] = digit;
    end
    if (count > 0 && bcd[4*(count-1)+:4] == 4'd0) bcd[4*(count-1)+:4] = 4'(1 + $urandom_range(8));
    return bcd;
  endfunction

  static function coef_t nines(int count);
    coef_t bcd = '0;
    for (int i = 0; i < count; i++) bcd[4*i+:4] = 4'd9;
    return bcd;
  endfunction

  static function logic [127:0] bcd_to_binary(coef_t bcd);
    logic [127:0] value = '0;
    for (int i = DIGITS - 1; i >= 0; i--) value = value * 128'd10 + 128'(bcd[4*i+:4]);
    return value;
  endfunction

  static function logic [127:0] power_of_ten(int count);
    logic [127:0] value = 128'd1;
    for (int i = 0; i < count; i++) value = value * 128'd10;
    return value;
  endfunction

  static function logic [9:0] dpd_declet(logic [3:0] high, logic [3:0] middle, logic [3:0] low);
    logic a, b, c, d, e, f, g, h, i, j, k, m;
    {a, b, c, d} = high;
    {e, f, g, h} = middle;
    {i, j, k, m} = low;
    case ({
      a, e, i
    })
      3'b000:  return {b, c, d, f, g, h, 1'b0, j, k, m};
      3'b001:  return {b, c, d, f, g, h, 1'b1, 1'b0, 1'b0, m};
      3'b010:  return {b, c, d, j, k, h, 1'b1, 1'b0, 1'b1, m};
      3'b100:  return {j, k, d, f, g, h, 1'b1, 1'b1, 1'b0, m};
      3'b110:  return {j, k, d, 1'b0, 1'b0, h, 1'b1, 1'b1, 1'b1, m};
      3'b101:  return {f, g, d, 1'b0, 1'b1, h, 1'b1, 1'b1, 1'b1, m};
      3'b011:  return {b, c, d, 1'b1, 1'b0, h, 1'b1, 1'b1, 1'b1, m};
      default: return {2'b00, d, 1'b1, 1'b1, h, 1'b1, 1'b1, 1'b1, m};
    endcase
  endfunction

  // one of the 24 declets that the standard decodes but never writes
  static function logic [9:0] noncanonical_declet();
    logic [1:0] top = 2'(1 + $urandom_range(2));
    return {
      top, 1'($urandom_range(1)), 2'b11, 1'($urandom_range(1)), 3'b111, 1'($urandom_range(1))
    };
  endfunction

  static function logic [109:0] dpd_trailing(coef_t bcd, int declets);
    logic [109:0] field = '0;
    for (int j = 0; j < declets; j++)
    field[10*j+:10] = dpd_declet(bcd[12*j+8+:4], bcd[12*j+4+:4], bcd[12*j+:4]);
    return field;
  endfunction

  // canonical encoding of (-1)^sign * bcd * 10^(biased - bias)
  static function data_t encode_finite(logic [FMT_W-1:0] fmt, bit sign, coef_t bcd, int biased);
    data_t image = '0;
    logic [13:0] exponent = 14'(biased);
    logic [127:0] binary;
    logic [109:0] trailing;
    case (fmt[1:0])
      2'b00: begin
        logic [3:0] lead = bcd[63:60];
        image[63] = sign;
        image[62:58] = lead < 4'd8 ? {exponent[9:8], lead[2:0]} : {2'b11, exponent[9:8], lead[0]};
        image[57:50] = exponent[7:0];
        trailing = dpd_trailing(bcd, 5);
        image[49:0] = trailing[49:0];
      end
      2'b10: begin
        logic [3:0] lead = bcd[135:132];
        image[127] = sign;
        image[126:122] = lead < 4'd8 ? {exponent[13:12], lead[2:0]} : {2'b11, exponent[13:12], lead[0]};
        image[121:110] = exponent[11:0];
        image[109:0] = dpd_trailing(bcd, 11);
      end
      2'b01: begin
        binary = bcd_to_binary(bcd);
        image[63] = sign;
        if (binary < (128'd1 << 53)) begin
          image[62:53] = exponent[9:0];
          image[52:0]  = binary[52:0];
        end else begin
          image[62:61] = 2'b11;
          image[60:51] = exponent[9:0];
          image[50:0]  = binary[50:0];
        end
      end
      default: begin
        binary = bcd_to_binary(bcd);
        image[127] = sign;
        image[126:113] = exponent;
        image[112:0] = binary[112:0];
      end
    endcase
    return image;
  endfunction

  // infinity or NaN, with the payload given as BCD digits
  static function data_t encode_special(logic [FMT_W-1:0] fmt, int kind, bit sign, coef_t payload);
    data_t image = '0;
    logic [4:0] marker = kind == SPECIAL_INF ? 5'b11110 : 5'b11111;
    logic [127:0] binary = bcd_to_binary(payload);
    logic [109:0] trailing = dpd_trailing(payload, fmt[1] ? 11 : 5);
    if (fmt[1]) begin
      image[127] = sign;
      image[126:122] = marker;
      image[121] = kind == SPECIAL_SNAN;
      if (kind != SPECIAL_INF) image[109:0] = fmt[0] ? binary[109:0] : trailing;
    end else begin
      image[63] = sign;
      image[62:58] = marker;
      image[57] = kind == SPECIAL_SNAN;
      if (kind != SPECIAL_INF) image[49:0] = fmt[0] ? binary[49:0] : trailing[49:0];
    end
    return image;
  endfunction

  function int random_exponent(logic [FMT_W-1:0] fmt);
    int biased = exp_center[fmt[1:0]] + urange(-exp_spread, exp_spread);
    if (chance(10)) biased = urange(0, max_biased_exp(fmt));
    if (biased < 0) biased = 0;
    if (biased > max_biased_exp(fmt)) biased = max_biased_exp(fmt);
    return biased;
  endfunction

  function int random_length(logic [FMT_W-1:0] fmt);
    case ($urandom_range(
        3
    ))
      0: return urange(1, 3);
      1: return precision(fmt);
      default: return urange(1, precision(fmt));
    endcase
  endfunction

  function data_t finite(logic [FMT_W-1:0] fmt);
    return encode_finite(fmt, 1'($urandom_range(1)), random_digits(random_length(fmt)),
                         random_exponent(fmt));
  endfunction

  function data_t zero(logic [FMT_W-1:0] fmt);
    return encode_finite(fmt, 1'($urandom_range(1)), '0, random_exponent(fmt));
  endfunction

  // NaN payloads: empty, short, or the longest one the format keeps
  function data_t nan(logic [FMT_W-1:0] fmt, bit signaling);
    coef_t payload;
    case ($urandom_range(
        3
    ))
      0: payload = '0;
      1: payload = random_digits(urange(1, 4));
      2: payload = nines(precision(fmt) - 1);
      default: payload = random_digits(precision(fmt) - 1);
    endcase
    return encode_special(
        fmt, signaling ? SPECIAL_SNAN : SPECIAL_QNAN, 1'($urandom_range(1)), payload
    );
  endfunction

  function data_t longest_snan(logic [FMT_W-1:0] fmt);
    return encode_special(fmt, SPECIAL_SNAN, 1'($urandom_range(1)), nines(precision(fmt) - 1));
  endfunction

  function data_t extreme(logic [FMT_W-1:0] fmt);
    int p = precision(fmt);
    bit sign = 1'($urandom_range(1));
    case ($urandom_range(
        4
    ))
      0: return encode_finite(fmt, sign, nines(p), max_biased_exp(fmt));
      1: return encode_finite(fmt, sign, coef_t'(1), 0);
      2: return encode_finite(fmt, sign, coef_t'(1) << (4 * (p - 1)), 0);
      3: return encode_finite(fmt, sign, random_digits(p), max_biased_exp(fmt) - urange(0, 2));
      default: return encode_finite(fmt, sign, random_digits(urange(1, p)), urange(0, 2));
    endcase
  endfunction

  // encodings that are read as the standard says and must never be written back
  function data_t noncanonical(logic [FMT_W-1:0] fmt);
    data_t image;
    int p = precision(fmt);
    case ($urandom_range(
        4
    ))
      0: begin
        image = fmt[1] ? nan(fmt, chance(50)) :
            encode_special(fmt, SPECIAL_INF, 1'($urandom_range(1)), '0);
        if (fmt[1]) image[120:110] = 11'($urandom);
        else image[56:0] = 57'({$urandom, $urandom});
      end
      1: begin
        image = nan(fmt, chance(50));
        if (fmt[0]) begin
          logic [127:0] big = power_of_ten(p - 1) + 128'($urandom);
          if (fmt[1]) image[109:0] = big[109:0];
          else image[49:0] = big[49:0];
        end else if (fmt[1]) image[120:110] = 11'($urandom | 1);
        else image[56:50] = 7'($urandom | 1);
      end
      2: begin
        image = finite(fmt);
        if (fmt[1:0] == 2'b01) begin
          logic [127:0] big = power_of_ten(DIGITS_D64) + 128'($urandom) + (128'($urandom) << 20);
          image[62:61] = 2'b11;
          image[60:51] = 10'(random_exponent(fmt));
          image[50:0]  = big[50:0];
        end else if (fmt[1:0] == 2'b11) begin
          if (chance(50)) begin
            logic [127:0] big = power_of_ten(DIGITS) + 128'({$urandom, $urandom, $urandom});
            image[112:0] = big[112:0];
          end else begin
            image[126:125] = 2'b11;
            image[120:0]   = 121'({$urandom, $urandom, $urandom, $urandom});
          end
        end else begin
          int count = fmt[1] ? 11 : 5;
          for (int j = 0; j < count; j++)
          if (j == 0 || chance(40)) image[10*j+:10] = noncanonical_declet();
        end
      end
      3: begin
        image = finite(fmt);
        image[127:64] = {$urandom, $urandom};
      end
      default: begin
        image = finite(fmt);
        if (!fmt[1]) image[127:64] = {$urandom, $urandom};
        else image[109:0] = 110'({$urandom, $urandom, $urandom, $urandom});
      end
    endcase
    if (!fmt[1] && chance(50)) image[127:64] = {$urandom, $urandom};
    return image;
  endfunction

  // binary64 images
  static function int_t binary64_image(bit sign, int biased, logic [51:0] fraction);
    return {sign, 11'(biased), fraction};
  endfunction

  static function int_t binary64_nan(bit sign, bit signaling, logic [50:0] payload);
    if (signaling && payload == '0) payload = 51'd1;
    return {sign, 11'h7ff, !signaling, payload};
  endfunction

  // payloads below 10^15 are kept by the conversion, larger ones read as zero
  static function logic [50:0] binary64_payload(bit fits);
    logic [50:0] value = 51'({$urandom, $urandom});
    if (fits) return value % 51'd1000000000000000;
    return 51'd1000000000000000 + value % (51'h7ffffffffffff - 51'd1000000000000000 + 51'd1);
  endfunction

  // the double nearest to a short decimal, such as 0.1 or 12.345
  static function int_t binary64_decimal(longint coefficient, int exponent);
    real value = real'(coefficient);
    if (exponent >= 0) value = value * (10.0 ** exponent);
    else value = value / (10.0 ** (-exponent));
    return $realtobits(value);
  endfunction

  function int_t binary64();
    bit sign = 1'($urandom_range(1));
    logic [51:0] fraction = 52'({$urandom, $urandom});
    int pick = $urandom_range(99);
    if (pick < 40) return binary64_image(sign, urange(1, 2046), fraction);
    if (pick < 55) return binary64_image(sign, urange(1023 - 70, 1023 + 70), fraction);
    if (pick < 62) return binary64_image(sign, 0, fraction);
    if (pick < 66) return binary64_image(sign, chance(50) ? urange(1, 3) : urange(2044, 2046), fraction);
    if (pick < 70) return binary64_image(sign, 0, '0);
    if (pick < 74) return binary64_image(sign, 2047, '0);
    if (pick < 80) return binary64_nan(sign, chance(40), binary64_payload(chance(60)));
    if (pick < 88) begin
      longint whole = chance(50) ? longint'(urange(0, 1000000)) : longint'({$urandom, $urandom} >> urange(11, 60));
      int_t image = $realtobits(real'(whole));
      image[63] = sign;
      return image;
    end
    if (pick < 96) begin
      longint coefficient = longint'(urange(1, 999999));
      int_t image = binary64_decimal(coefficient, urange(-20, 20));
      image[63] = sign;
      return image;
    end
    return {$urandom, $urandom};
  endfunction

  function data_t junk();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  // register image for a load, in the given format most of the time
  function data_t operand(logic [FMT_W-1:0] fmt);
    int pick = $urandom_range(99);
    if (pick < 46) return finite(fmt);
    if (pick < 54) return zero(fmt);
    if (pick < 59) return encode_special(fmt, SPECIAL_INF, 1'($urandom_range(1)), '0);
    if (pick < 64) return nan(fmt, 1'b0);
    if (pick < 68) return nan(fmt, 1'b1);
    if (pick < 78) return extreme(fmt);
    if (pick < 92) return noncanonical(fmt);
    return junk();
  endfunction

  // target exponent of rescale, in and out of the format's range
  function int_t rescale_target(logic [FMT_W-1:0] fmt);
    int low = fmt[1] ? QMIN_D128 : QMIN_D64;
    int high = fmt[1] ? QMAX_D128 : QMAX_D64;
    int nearby = exp_center[fmt[1:0]] - bias(fmt) + urange(-20, 20);
    longint qmin = longint'(low);
    longint qmax = longint'(high);
    longint target;
    case ($urandom_range(
        9
    ))
      0: target = qmin;
      1: target = qmax;
      2: target = qmin - longint'(urange(1, 3));
      3: target = qmax + longint'(urange(1, 3));
      4: target = chance(50) ? 64'h8000_0000_0000_0000 : 64'h7fff_ffff_ffff_ffff;
      5: target = {$urandom, $urandom};
      6: target = chance(50) ? -7000 : 7000;
      default: target = longint'(nearby);
    endcase
    return int_t'(target);
  endfunction

  function logic [RND_W-1:0] rounding(int dynamic_percent = 20, int illegal_percent = 0);
    if (chance(illegal_percent)) return RND_W'(5 + $urandom_range(1));
    if (chance(dynamic_percent)) return RM_DYNAMIC;
    return RND_W'($urandom_range(4));
  endfunction

  // enables are rare in new status values because every trap costs a flush
  function int_t status_value(int enable_percent = 10, int illegal_percent = 0);
    int_t value = {$urandom, $urandom};
    value[SR_ENABLES_LSB+:FLAG_W] = chance(enable_percent) ? FLAG_W'($urandom) : '0;
    value[SR_RMODE_LSB+:3] = chance(illegal_percent) ? 3'(5 + $urandom_range(2)) :
        3'($urandom_range(4));
    return value;
  endfunction

endclass
