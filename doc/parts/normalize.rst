Normalization (pmt_nrm)
=======================

1. Design
---------

pmt_nrm turns each spectrum slot released by pmt_rob into one normalized
spectrum of signed 8-bit samples for the input ring. It keeps a running mean
and variance for every channel of every beam, scales each sample to a noise
standard deviation of 16 codes, clips outliers, and, when zero-DM is in use,
subtracts the mean of the valid channels of the spectrum.

A spectrum is processed in two passes. The first pass reads the pool buffer
through pmt_slot_if, normalizes two channels per cycle against the statistics
RAM, updates the statistics and writes the result into one half of a
double-buffered spectrum buffer, while it sums the valid samples and counts
them. The second pass reads that half back at 32 channels per cycle,
subtracts the zero-DM mean and sends the spectrum as NUM_CHANNELS/32 beats of
256 bits. The first pass of the next spectrum runs in the other half
meanwhile. The pool buffer is returned as soon as the first pass has read it.

Samples are flagged (code -128) when their channel is masked, their channel
block is absent, the slot has no buffer, or the pool read of their word
reported an error. Flagged samples never update the statistics and never
enter the zero-DM mean.

2. Ports and parameters
-----------------------

The ports of pmt_nrm are listed in the table below.

================  =========  ====================================================
Port              Direction  Meaning
================  =========  ====================================================
clk               in         core clock
reset             in         synchronous reset, active high
cfg_search[2]     in         search settings, bank selected by the slot's bank bit
slot              sink       pmt_slot_if, slot tokens, pool reads, buffer returns
spectrum          source     pmt_spectrum_if, normalized spectra
count             source     pmt_count_if, counter increments
log               source     pmt_log_if, error-log events
scrub             responder  pmt_scrub_if, scrub pacing and ECC reports
================  =========  ====================================================

The build parameter ENABLE_ZERO_DM (default 1) keeps the zero-DM sum, the
reciprocal table and the subtraction. With ENABLE_ZERO_DM = 0 they are left out
and the output equals the clipped normalized sample, whatever
zero_dm_enable says.

3. Configuration
----------------

pmt_nrm reads cfg_search[bank].normalize, where bank is the bank bit of the
slot token. Its fields are given in the next table.

================  ==============  ================================================================
Field             Width           Meaning
================  ==============  ================================================================
mean_shift        4               mean update shift (0 to 15)
variance_shift    4               variance update shift (0 to 15)
clip_level        7               largest output magnitude (0 to 127)
zero_dm_enable    1               subtract the zero-DM mean
initial_variance  32              variance given to a channel when it is seeded, unsigned
                                  16.16 fixed point
channel_mask      NUM_CHANNELS    bit c set masks channel c in every beam
================  ==============  ================================================================

The register block must provide initial_variance and NUM_CHANNELS/32 mask
words of 32 bits for each bank. The fields are read while the spectrum passes
through the unit, the shifts, initial_variance and the mask during the first
pass and clip_level and zero_dm_enable during both, so a bank must not be
rewritten while a token naming it is inside pmt_nrm.

4. Arithmetic
-------------

4.1 Statistics
~~~~~~~~~~~~~~

Each (beam, channel) has a statistics entry: a seeded bit, the mean M as an
unsigned 24-bit number with 16 fraction bits (U8.16), and the variance V as an
unsigned 32-bit number with 16 fraction bits (U16.16). Below, M and V are the
integers stored, x is the 8-bit channel sample read as unsigned, floor() rounds
towards minus infinity and ">>>" is an arithmetic right shift, which equals
floor of the division by the power of two.

For a valid sample (section 4.4) the entry is used and updated as follows.

When the entry is not seeded, or its RAM word reported a double-bit error, the
sample seeds it. The entry becomes seeded with M = x * 2^16 and V =
initial_variance, and the normalized sample z is 0.

When the entry is seeded, the old M and V give the normalized sample, and then
the new values are written:

===========  ================================================  ==========================
Quantity     Definition                                        Range
===========  ================================================  ==========================
d            x * 2^16 - M                                      signed, 25 bits
e            d >>> 8                                           signed, 17 bits (S8.8)
W            max(V, 256)                                       unsigned, 32 bits
(m, s)       pmt_inv_sqrt(W)                                   16-bit mantissa, shift
P            e * m                                             signed, 33 bits
z0           (P + 2^(10+s)) >>> (11+s)                         signed
z            min(max(z0, -clip_level), clip_level)             signed, 8 bits
M'           M + (d >>> mean_shift)                            0 <= M' < 2^24
Q            e * e                                             unsigned, 33 bits
V'           V + ((Q - V) >>> variance_shift)                  0 <= V' < 2^32
===========  ================================================  ==========================

pmt_inv_sqrt is the shared inverse square root of the section "Inverse square
root", which gives 1/sqrt(W) as m * 2^-15 * 2^-s. Since V is in U16.16, the
product e * m * 2^-(11+s) equals (x - mean) * 16 / sqrt(variance), so z0 is that
value rounded half up. W is floored at 256 (a variance of 2^-8) so that a
constant channel gives a bounded gain. Note that the sample is normalized
against the statistics before its own update, and that the seeding sample
gives 0.

A flagged sample leaves its entry unchanged. The statistics are updated only
with raw samples, never with clipped ones.

4.2 Zero-DM mean
~~~~~~~~~~~~~~~~

Over the valid channels of the spectrum the first pass forms the sum S of the
clipped samples z (signed, at most 18 bits) and their count N (0 to
NUM_CHANNELS). The zero-DM mean is

   zdm = 0 when N = 0, and zdm = (S * R[N] + 2^23) >>> 24 otherwise,

with the reciprocal table R[N] = floor((2^25 + N) / (2N)) for N = 1 to 1024,
which is 2^24/N rounded half up in 25 unsigned bits (R[1] = 16,777,216,
R[3] = 5,592,405, R[1024] = 16,384). The magnitude of zdm never exceeds clip_level. The table
is a constant generated by dv/gen/gen_recip_table.py and committed with the
RTL.

The table holds 1,024 words of 25 bits (25,600 bits), more than the 4,096 bits
that the layout flow accepts as an array. It is therefore written as a case
statement, which synthesis turns into logic rather than memory. Its words are
smooth in N, so the logic is small: about 2,300 standard cells when
pmt_nrm_recip_table is mapped alone onto the ASAP7 RVT cells with the mapping
script of make synth. The platform has no ROM macro, and a constant needs no
SECDED.

4.3 Output sample
~~~~~~~~~~~~~~~~~

The output of a valid channel is

   y = min(max(z - zdm, -clip_level), clip_level)

when ENABLE_ZERO_DM = 1 and zero_dm_enable of the token's bank is set, and
y = z otherwise. A flagged channel gives -128. Because clip_level is at most
127, -128 never stands for data.

4.4 Valid samples
~~~~~~~~~~~~~~~~~

Channel c of a slot token is valid when all of the following hold:

- the token has a buffer (has_buffer),
- its channel block is present (present[c / 256]),
- channel_mask[c] of the token's bank is clear,
- the pool read of its word did not report read_error, and the word had no
  double-bit error in the response queue (section 6).

A spectrum with every channel masked therefore leaves as NUM_CHANNELS flagged
samples with zdm = 0, and no entry is read or written.

5. Interfaces
-------------

5.1 Slot tokens and pool reads
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A token is taken with valid and ready in the same cycle. ready is low during
reset, while the statistics are initialized or cleared (section 6), and while
neither half of the spectrum buffer can take the next spectrum.

For a token with a buffer, pmt_nrm reads word w = 0 to NUM_CHANNELS/8 - 1 of
every present channel block in ascending order, with ``read_valid``,
``read_buffer`` and ``read_word``. Word w holds channel 8w+k in bits 8k+7:8k.
Words of absent blocks are not read. At most eight reads are outstanding.
Responses are taken in request order on ``read_data_valid``, with
``read_error`` qualified by it. Any latency is accepted. The read signals are
registered, so the first read of a token without ``epoch_start`` leaves two
cycles after the token is taken.

``free_valid`` is asserted for one cycle with ``free_buffer`` once for every
token with a buffer, after the response to its last read has been received,
or, when no block is present, after the first pass has passed its last word.
Buffers are returned in token order. A token without a buffer causes no read
and no return.

5.2 Spectra
~~~~~~~~~~~

Every slot token gives one spectrum, in token order, as NUM_CHANNELS/32 beats.
Beat b holds output channels 32b to 32b+31, channel 32b+k in ``data[8k+7:8k]``.
``last`` marks the final beat. ``beam``, ``seq``, ``epoch_start`` and ``bank``
are those of the token on every beat. ``invalid`` is set on a beat when a pool
read of the spectrum reported read_error or failed the response queue check, or when a spectrum-buffer read of
this or an earlier beat of the spectrum found a double-bit error, so its value
on the last beat covers the whole spectrum. The data of an invalid spectrum
must not be used.

6. Initialization, epochs and resets
------------------------------------

After reset, pmt_nrm writes every statistics entry of every beam as not seeded
(NUM_BEAMS x NUM_CHANNELS/2 cycles, one RAM word of two channels per cycle)
before it takes the first token. Every channel is then seeded by its first
valid sample. The spectrum buffer is written with zeros in the first cycles of
the same sweep, so that the scrubber never reads an unwritten word. The
output ``cleared`` rises when the sweep has ended.

A token with epoch_start clears the statistics of its beam first. pmt_nrm waits
until earlier spectra have left the statistics pipeline, writes the beam's
NUM_CHANNELS/2 entries as not seeded, and then processes the token as usual,
so that its valid samples seed their channels. The clear happens whether or
not the token has a buffer.

A double-bit error in a statistics word reinitializes both channels of the
word. A valid channel of the word is seeded by its sample, and a flagged
channel is written as not seeded. The event is counted and logged.

Pool read responses wait in an eight-entry queue held in a SECDED RAM on a
register-file macro, with a three-entry output stage in flops that keeps the
timing of a queue in flops. A word with a double-bit error there is taken as a
pool read that reported read_error, so the spectrum is invalid and counts
READ_ERROR, and the error is reported on the scrub port. The queue is not
scrubbed, because every word is checked when it leaves the RAM a few cycles
after its write.

Reset returns every control register to its reset value. Spectra, reads and
buffers in flight are abandoned without a return, because pmt_rob shares the
reset, and the statistics are initialized again. From the second cycle of
reset no port is active (ready, read_valid, free_valid and the spectrum valid are low), and a
token offered from the first cycle after reset is taken when the
initialization ends.

Two requests never meet on one statistics entry. Pass 1 reads an entry and
writes it back 6 cycles later, and the next read of the same entry is at least
NUM_CHANNELS/2 cycles after the first. Initialization and clears write only
while the pipeline is empty. The spectrum buffer is written by pass 1 in one
half and read by pass 2 in the other. The ECC wrapper scrubs only in cycles
without a user access, and a user write to the scrubbed word wins over its
write-back.

7. Counters
-----------

pmt_nrm increments the counters below, each per beam (the token's beam) except
LOG_LOST, which carries beam 0. The increments of one spectrum are issued in id
order once its last beat has been read from the spectrum buffer.

====  ==================  =================================================================
Id    Name                Increment
====  ==================  =================================================================
0     SPECTRA             spectrum sent
1     NO_BUFFER           token without a buffer
2     MISSING_BLOCKS      token with a buffer and at least one absent channel block
3     NO_VALID_CHANNELS   spectrum with N = 0 (every channel flagged)
4     READ_ERROR          spectrum with at least one pool read error
5     STATISTICS_ECC      spectrum in which at least one statistics word had a double-bit
                          error
6     BUFFER_ECC          spectrum with a double-bit error in the spectrum buffer
7     EPOCH_CLEAR         token with epoch_start (statistics of the beam cleared)
8     LOG_LOST            error-log event lost because the log FIFO was full
====  ==================  =================================================================

8. Error log
------------

Events go through a four-entry FIFO to pmt_log_if. When the FIFO is full the
event is lost and LOG_LOST is counted. The unit field is UNIT_NRM, the beam
field the token's beam, and the codes are listed below.

====  ==================  ================================================================
Code  Event               Info
====  ==================  ================================================================
1     STATISTICS_ECC      one per statistics word with a double-bit error: sequence bits
                          15:0 in bits 31:16, first channel of the word in bits 15:0
2     READ_ERROR          once per spectrum with a pool read error: the sequence
3     BUFFER_ECC          once per spectrum with a spectrum-buffer double-bit error: the
                          sequence
====  ==================  ================================================================

9. Throughput
-------------

The first pass normalizes two channels per cycle and reads one pool word every
four cycles, so a spectrum takes NUM_CHANNELS/2 cycles plus a pipeline of about
15 cycles. The second pass sends one beat per cycle while the spectrum port is
ready. Sixteen spectra released at once by a window slide drain in about
8,500 cycles at full size, against a spectrum period of 52,429 cycles.
