// Channel model imports

package qph_channel_dpi;

  localparam int PROFILE_IDEAL = 0;
  localparam int PROFILE_15M = 1;
  localparam int PROFILE_50M = 2;
  localparam int PGA_UNITY = 128;

  import "DPI-C" function int qph_chan_create(input int profile, input real snr_db, input int seed,
                                              input real start_phase, input real ppm);
  import "DPI-C" function int qph_chan_create_raw(input int profile, input real adc_gain,
                                                  input real noise_sigma, input int seed,
                                                  input real start_phase, input real ppm);
  import "DPI-C" function void qph_chan_free(input int handle);
  import "DPI-C" function void qph_chan_push(input int handle, input int dac);
  import "DPI-C" function int qph_chan_pull(input int handle, input int freq_word, input int gain_word);
  import "DPI-C" function real qph_chan_instant(input int handle);
  import "DPI-C" function void qph_chan_stats(input int handle, output int stats[4]);
  import "DPI-C" function int qph_chan_taps(input int profile, output real taps[64]);
  import "DPI-C" function int qph_chan_coef(input int profile, input real snr_db, output int delay,
                                            output int ffe[16], output int fb[16], output real adc_gain);
  import "DPI-C" function real qph_chan_noise_sigma(input int profile, input real snr_db);
  import "DPI-C" function int qph_chan_coef_at(input int profile, input real snr_db,
                                               input real phase, output int delay,
                                               output int ffe[16], output int fb[16]);

  import "DPI-C" function int qph_chan_set_profile(input int handle, input int profile);
  import "DPI-C" function void qph_chan_set_gain(input int handle, input real adc_gain);
  import "DPI-C" function void qph_chan_set_noise(input int handle, input real noise_sigma);
  import "DPI-C" function int qph_chan_change(input int handle, input int profile, input real snr_db);
  import "DPI-C" function void qph_chan_mute(input int handle, input int mute);
  import "DPI-C" function void qph_chan_set_ppm(input int handle, input real ppm);
  import "DPI-C" function void qph_chan_shift(input int handle, input real symbols);
  import "DPI-C" function real qph_chan_pulse(input int profile, input real t);
  import "DPI-C" function void qph_chan_burst(input int handle, input int first, input int length,
                                              input real shift, input real echo, input real sigma);
  import "DPI-C" function int qph_chan_burst_hits(input int handle);
  import "DPI-C" function int qph_chan_word(input int handle, input int index);

endpackage
