// Reference filter of the sigma-delta front end unit benches (specification, section 5.1): the
// +-1 bits of one run convolved directly with the boxcar kernel h_N = ones(R) * .. * ones(R),
// built by repeated convolution, decimated at k_m = (m + 1) R - 1; and the integrator value at
// an output's last bit obtained from the outputs alone, as the N-fold running sum of raw[0..m].

class sdf_ref_filter;
  localparam integer KERNEL_MAX = 1024;  // N (R - 1) + 1 <= 4 x 255 + 1
  localparam integer HIST = 2048;

  int order;
  int ratio;
  int kernel_len;
  longint kernel[KERNEL_MAX];
  bit history[HIST];  // bit k at k % HIST, 1 = +1
  longint bit_count;  // bits since the start of the run
  longint running_sum[5];  // running sums 1..order of raw over the outputs so far

  function new();
    start(1, 1);
  endfunction

  // A (re)start: bit 0 is the next bit pushed; the sums start from zero.
  function void start(int new_order, int new_ratio);
    longint previous     [KERNEL_MAX];
    int     previous_len;
    order = new_order;
    ratio = new_ratio;
    kernel[0] = 1;
    kernel_len = 1;
    for (int stage = 0; stage < order; stage++) begin
      for (int j = 0; j < kernel_len; j++) previous[j] = kernel[j];
      previous_len = kernel_len;
      kernel_len   = previous_len + ratio - 1;
      for (int j = 0; j < kernel_len; j++) begin
        kernel[j] = 0;
        for (int i = 0; i < ratio; i++)
        if (j - i >= 0 && j - i < previous_len) kernel[j] += previous[j-i];
      end
    end
    bit_count = 0;
    for (int s = 0; s < 5; s++) running_sum[s] = 0;
  endfunction

  function void push(bit value);
    history[bit_count%HIST] = value;
    bit_count++;
  endfunction

  // The bit just pushed is the last bit of output m = bit_count / R - 1.
  function bit output_done();
    output_done = bit_count > 0 && bit_count % ratio == 0;
  endfunction

  function longint output_index();
    output_index = bit_count / ratio - 1;
  endfunction

  function bit newest();
    newest = history[(bit_count-1)%HIST];
  endfunction

  // raw of the output whose last bit was pushed last; bits before bit 0 count as 0.
  function longint raw();
    longint sum;
    longint k;
    sum = 0;
    k   = bit_count - 1;
    for (int j = 0; j < kernel_len && k - j >= 0; j++)
    sum += history[(k-j)%HIST] ? kernel[j] : -kernel[j];
    raw = sum;
  endfunction

  // Integrator I_N at the output's last bit, modulo 2^width: the N-fold running sum of the raw
  // outputs (the combs' inverse), fed with raw() once per output in order.
  function longint integrator(longint raw_value, int width);
    running_sum[1] += raw_value;
    for (int s = 2; s <= order; s++) running_sum[s] += running_sum[s-1];
    integrator = running_sum[order] & ((longint'(1) << width) - 1);
  endfunction
endclass
