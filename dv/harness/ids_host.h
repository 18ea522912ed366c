// ============================================================================
// ids_host.h : host driver, buffers, descriptors and frame checks
// ============================================================================
#pragma once
#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "ids_bench.h"
#include "ids_dpb.h"
#include "ids_syntax.h"

namespace harness {

struct HostOptions {
  std::string stream_path;
  std::string golden_path;
  std::string mb_types_path;
  std::string dump_path;
  std::string scenario       = "decode";  // decode, reject, reset-hard, reset-soft
  std::string pitch          = "fit";  // fit, pow2, or bytes (a multiple of 64 below 65536)
  bool        lifo_buffers   = true;
  int         queue_depth    = 1;
  int         max_pictures   = -1;
  bool        access_units   = false;  // every byte of each access unit, not its slices only
  bool        picture_by_header = false;  // pictures start at a changed slice header, not at
                                          // first_mb_in_slice 0
  int         reset_picture  = 1;
  uint64_t    reset_cycles   = 3000;
  uint64_t    reset_beats    = 40;
  int         reset_hold     = 8;  // cycles with rst_n low in a mid-run hardware reset
  std::string reset_split;  // write or read: reset between the bursts of a long spill record
  int         reset_after_status_b = -1;  // hardware reset this many cycles after the status
                                          // record's B handshake of the reset picture
  uint64_t    hang_cycles    = 100000;
  uint64_t    mb_cycle_limit = 4000;
  uint64_t    seed           = 1;
  bool        reject_then_decode = false;
  bool        allow_errors       = false;  // damaged stream, the golden is the model's
  std::string model_status_path;           // damaged stream, the model's picture status
  int         motion_write_error = -1; // picture whose first motion beat gets SLVERR
  std::string inject_traffic;          // spill-write, spill-read, spill, writeback, colocated-read,
                                       // stream-read, status-write
  int         inject_picture     = 1;  // first picture that may take the errors, decode order
  int         inject_count       = 1;  // bursts answered with an error, 0 for every burst
  uint32_t    inject_resp        = 2;  // SLVERR, or DECERR
  bool        inject_data_kept   = false;  // stream-read, status-write: the burst keeps its data
  int         truncate_picture   = -1; // picture whose last slice is cut short
  int         truncate_percent   = 30; // share of that slice's bytes kept
  int         empty_picture      = -1; // picture whose slices end right after their headers
  int         spill_write_error  = -1; // picture whose column 1 deblocking spill writes get SLVERR
  int         spill_error_burst  = 1;  // on the first or the second burst of the record
  double      target_cycles      = 0;  // cycles per macroblock, 0 for none
  double      target_ref_bytes   = 0;  // reference bytes per inter macroblock
};

// Model's status of one damaged picture
struct ModelStatus {
  uint32_t err_flags = 0;  // error classes
  uint32_t concealed = 0;
  uint32_t slices    = 0;
};

// One coded picture of the stream
struct CodedPicture {
  std::vector<uint8_t>     bytes;  // slice NAL units, or the access unit, Annex B
  std::vector<SliceHeader> slices;
  size_t                   last_slice = 0;  // offset of the last slice NAL unit in bytes
  size_t                   header_end = 0;  // bytes up to the end of the first slice header
  Sps                      sps;
  Pps                      pps;
  char                     type = 'I';
};

struct FrameBuffer {
  uint64_t luma        = 0;
  uint64_t chroma      = 0;
  uint64_t motion      = 0;
  bool     in_dpb      = false;
  bool     output_wait = false;
  int      busy_until  = -1;  // last job that lists it
  bool     tainted     = false;  // holds samples the injected errors left open
};

struct SlotEntry {
  uint32_t flags       = 0;
  uint32_t frame_num   = 0;
  int32_t  poc_top     = 0;
  int32_t  poc_bottom  = 0;
  uint64_t luma_base   = 0;
  uint64_t chroma_base = 0;
  uint64_t motion_base = 0;
};

// One descriptor handed to the block
struct Job {
  int                              picture = -1;  // coded picture, -1 for synthetic
  int                              ring_entry = 0;
  uint32_t                         tag        = 0;
  uint32_t                         cur_slot   = 0;
  int                              buffer     = -1;
  DpbPicture                       dpb_entry;
  PocState                         poc_state;
  std::array<SlotEntry, kSlotCount> table{};
  std::vector<int>                 listed_buffers;

  // Memory
  uint64_t stream_addr = 0;
  uint32_t stream_len  = 0;
  uint64_t param_addr  = 0;
  uint64_t dpb_addr    = 0;
  uint64_t status_addr = 0;
  uint32_t width_mbs   = 0;
  uint32_t height_mbs  = 0;
  uint32_t pitch       = 0;

  // Expectations
  bool     expect_reject  = false;
  uint32_t expect_reason  = 0;
  bool     expect_axi_err = false;  // set-up read error of a rejected picture
  uint32_t axi_errors     = 0;      // decode bursts of the picture answered with an error
  bool     frame_unchecked = false;  // spill data lost, so the frame differs
  bool     no_set_up_read = false;
  uint32_t whole_read_errors = 0;  // set-up regions answered with an error on every burst
  bool     clear_frame_mbs_only = false;
  std::string cover_name;
  uint64_t spill_offset   = 0;

  // Injected errors
  bool     tainted               = false;  // refers to a tainted buffer, frame not compared
  bool     stream_errors_allowed = false;
  bool     expect_stream_error   = false;  // slice cut short: a stream class must be flagged
  bool     empty_data            = false;  // no slice data: every slice ends in TRUNC
  int      damaged_row           = -1;     // first macroblock row that lost spilled data
  std::vector<uint64_t>    lost_writes;    // write-back bursts answered with an error
  std::vector<std::string> error_covers;
  bool     stream_damaged        = false;  // stream bursts answered with zero data
  uint64_t stream_protect        = 0;      // stream bytes that take no error
  bool     status_write_error    = false;
  bool     status_error_hit      = false;
  uint64_t status_error_events   = 0;      // status write errors up to its own B response
  std::vector<uint8_t>     status_shadow;  // record beats whose write was dropped

  // Ownership: queued from the cycle after the QUEUE_TAIL write's access
  // phase until QUEUE_HEAD passes it, two cycles after its status B handshake
  uint64_t ring_addr      = 0;
  uint64_t spill_base     = 0;
  uint32_t poc_cycle_len  = 0;
  uint64_t queued_cycle   = UINT64_MAX;
  uint64_t passed_cycle   = UINT64_MAX;

  // Progress
  bool     status_written = false;
  bool     done           = false;
  uint64_t submit_cycle   = 0;
  uint64_t start_cycle    = 0;
  uint64_t end_cycle      = 0;
  uint64_t ref_beats      = 0;
  std::map<uint32_t, uint64_t> colocated_bytes;  // co-located read bytes by reference slot
  std::vector<uint8_t> luma_writes;
  std::vector<uint8_t> chroma_writes;
  std::vector<uint8_t> motion_writes;
};

class Host {
 public:
  Host(Bench &bench, const HostOptions &options);

  bool        load_stream();
  int         run();
  std::string position();

 private:
  // Set-up
  void     configure_block();
  void     check_after_hardware_reset();
  uint64_t allocate(uint64_t size, uint64_t align);
  void     reset_host_state(bool queue_cleared);

  // Decoding
  bool run_decode(bool allow_reset);
  bool try_submit(int picture);
  void write_job(Job &job);
  void ring_doorbell(int count, uint32_t reserved_bits = 0);
  bool wait_irq(bool allow_reset);
  void service_irq();
  void complete_job(Job &job);
  void check_status_record(const Job &job);
  bool load_model_status();
  void check_model_status(const Job &job, const uint8_t *record);
  void check_model_counters();
  void drain_outputs();
  void compare_frame(const DpbPicture &picture, const Job &job);
  void free_buffers();
  bool final_checks();
  void clear_counters();

  // Memory checks
  std::string check_access(const Access &access);
  std::string check_ownership(const Access &access);
  bool        owns(const Job &job, const Access &access) const;
  std::string region_owner(const Access &access) const;
  int         attributed_job(bool write, uint32_t id, uint64_t addr, uint32_t beats) const;
  int         head_job() const;
  bool        expects_axi(const Job &job) const { return job.expect_axi_err || job.axi_errors > 0; }
  std::string spill_layout(const Access &access, const Job &job) const;
  void        on_write_address(uint32_t id, uint64_t addr);
  void        on_write_response(uint32_t id, uint64_t addr);
  void        on_error_response(bool write, uint32_t id, uint64_t addr, uint32_t beats);
  void        on_dropped_beat(uint32_t id, uint64_t addr, const uint8_t *data, uint32_t strb);
  void        check_whole_read_errors(const Job &job);
  void        check_write_coverage(Job &job);
  void        check_colocated_reads(const Job &job);
  Job        *active_job();

  // Error injection
  struct InjectPoint {
    bool     write  = false;
    int      store  = 0;
    int      row    = 0;
    int      column = 0;
    int      half   = 0;
    uint64_t burst  = 0;  // write-back or co-located burst number in the picture
    bool     hit    = false;
  };
  bool     injects_spill() const;
  bool     injects_errors() const {
    return !options_.inject_traffic.empty() || options_.truncate_picture >= 0 ||
           options_.empty_picture >= 0;
  }
  bool     empty_slice_data(CodedPicture &picture);
  uint32_t injected_classes() const;
  bool     takes_injection(int index) const;
  bool     plan_injection(Job &job, int job_index);
  uint32_t inject_response(bool write, uint32_t id, uint64_t addr, uint32_t beats);
  void     check_injection_reached(const Job &job);
  void     check_injected_status(const Job &job, const uint8_t *record);
  void     check_injected_counters();
  void     check_status_error(const Job &job);
  bool     sample_unchecked(const Job &job, bool chroma, uint64_t column, uint64_t line) const;

  // Scenarios
  int  run_reject();
  bool reject_case(int variant);
  bool descriptor_error_case(bool status_align);
  bool reset_in_picture(bool hard);
  void arm_status_reset();
  bool status_reset_due(const AxiPorts &ports);
  bool status_reset_waits();
  void check_status_reset();
  int  run_registers();
  void queue_rejected(uint32_t tag);
  void check_reset_values(const char *when);
  void register_fields();
  void completion_timing();
  void busy_counter_clear();
  void enable_cleared_in_fetch();
  void idle_soft_resets();
  bool soft_reset_wait(uint32_t ctrl);
  void descriptor_error_rules();
  bool drain_queue();
  bool wait_status_write(const Job &job);
  void tail_write_at_head_advance();
  void queue_base_moved();
  void prefetch_descriptor_error();
  void mb_count_timing();
  void done_before_soft_reset();
  void flush_outputs();
  std::vector<uint32_t> read_counters();
  void expect_register(const char *what, uint32_t addr, uint32_t expected, bool error);
  void expect_write(const char *what, uint32_t addr, uint32_t data, uint32_t strb, bool error);

  // Metrics and cover points
  void cover(std::string point, uint64_t count = 1) {
    for (char &c : point)
      if (c == ' ') c = '_';
    covers_[point] += count;
  }
  void load_mb_types();
  void print_metrics();

  Bench                     &bench_;
  Report                    &report_;
  HostOptions                options_;
  std::mt19937_64            random_;

  std::vector<uint8_t>       stream_;
  std::vector<CodedPicture>  pictures_;
  FILE                      *golden_ = nullptr;
  FILE                      *dump_   = nullptr;

  // Memory layout
  uint64_t                   next_addr_   = 0;
  uint64_t                   ring_base_   = 0;
  uint64_t                   spill_base_  = 0;
  std::array<uint64_t, 4>    param_addr_{};
  std::array<uint64_t, 4>    dpb_addr_{};
  std::array<uint64_t, 4>    status_addr_{};
  std::array<uint64_t, 4>    stream_area_{};
  uint64_t                   stream_area_size_ = 0;

  // Host state
  Dpb                        dpb_;
  std::vector<FrameBuffer>   buffers_;
  std::vector<int>           free_order_;
  std::array<int, kSlotCount> slot_owner_{};  // decode index, -1 when free
  std::vector<Job>           jobs_;
  std::deque<DpbPicture>     pending_outputs_;
  int                        tail_          = 0;
  int                        queue_base_    = 0;  // queue count of the run's first job
  int                        head_          = 0;
  int                        first_open_    = 0;  // oldest job without status write
  int                        outputs_done_  = 0;
  uint64_t                   pic_done_seen_ = 0;
  bool                       reset_fired_   = false;
  int                        status_reset_job_   = -1;  // job whose status B places the reset
  bool                       status_reset_fired_ = false;
  uint64_t                   status_reset_cycle_ = 0;
  uint64_t                   split_seen_    = 0;
  bool                       soft_reset_    = false;
  uint64_t                   writeback_beats_ = 0;
  int                        width_mbs_     = 0;
  int                        height_mbs_    = 0;
  uint32_t                   pitch_         = 0;
  uint64_t                   records_       = 0;
  uint64_t                   decoded_mbs_   = 0;

  // Metrics
  uint64_t                   inter_mbs_     = 0;
  bool                       have_mb_types_ = false;
  uint64_t                   ref_beats_pb_  = 0;
  std::map<std::string, uint64_t> covers_;
  uint64_t                   ref_mark_      = 0;
  // ERR_COUNT5 events the specification expects since the run's start: one
  // per failed burst, but one per parameter block or DPB table read of a
  // picture however many of its bursts failed
  uint64_t                   axi_events_    = 0;
  std::map<std::pair<int, uint32_t>, uint32_t> set_up_error_bursts_;  // (job, region) to bursts
  uint32_t                   irq_seen_      = 0;
  bool                       run_expects_errors_ = false;
  bool                       host_only_     = false;
  bool                       have_output_poc_ = false;
  int                        last_output_poc_ = 0;
  std::vector<ModelStatus>   model_status_;
  std::array<uint64_t, 16>   model_class_pictures_{};

  // Error injection
  std::mt19937_64            inject_random_;
  std::vector<InjectPoint>   inject_points_;
  int                        inject_target_ = -1;  // job that takes the errors
  int                        inject_job_    = -1;  // job the burst counts belong to
  int                        spill_key_[2][4]{};
  int                        spill_pass_[2][4]{};
  uint64_t                   writeback_bursts_ = 0;
  uint64_t                   colocated_reads_  = 0;
  uint64_t                   stream_reads_     = 0;
  uint64_t                   every_burst_hits_ = 0;  // bursts failed under --inject-count all
  uint64_t                   status_error_events_ = 0;  // status writes answered with an error
  std::array<uint64_t, 16>   injected_class_pictures_{};
};

}  // namespace harness
