// ============================================================================
// tb_frame.cpp : frame staging, shader hook and result comparison
// ============================================================================

#include "tb_frame.h"

#include <algorithm>
#include <cstdio>
#include <set>

namespace tb {

// ============================================================================
// Frame building
// ============================================================================

uint64_t tiles_x(const hy_ref::Desc& desc) { return (desc.width + build().tile_px - 1) / build().tile_px; }
uint64_t tiles_y(const hy_ref::Desc& desc) { return (desc.height + build().tile_px - 1) / build().tile_px; }

hy_ref::StateWords plain_state() {
  hy_ref::State state{};
  state.color_mask = 0xF;
  return hy_ref::encode_state(state);
}

// Every slot has its own surfaces, heap and header tables above 4 GiB
hy_ref::Frame default_frame(uint32_t width, uint32_t height, int slot) {
  hy_ref::Frame frame{};
  hy_ref::Desc& desc  = frame.desc;
  uint64_t      base  = static_cast<uint64_t>(slot + 1) << 32;
  desc.width          = width;
  desc.height         = height;
  desc.rgb10a2        = false;
  desc.store_ds       = false;
  desc.color_base     = base;
  desc.color_stride   = ((4 * width + 63) / 64) * 64 + 64;
  desc.ds_base        = base + 0x40000000ull;
  desc.spill_base     = base + 0x80000000ull;
  desc.heap_base      = base + 0xC0000000ull;
  desc.heap_size      = 4u << 20;
  desc.tile_hdr_base  = base + 0xD0000000ull;
  desc.group_hdr_base = base + 0xD1000000ull;
  desc.clear_color    = 0x80402010u;
  desc.clear_ds       = 0x00FFFFFFu;
  for (auto& state : frame.states) state = plain_state();
  return frame;
}

// Ends the packet, as an empty-frame beat when it holds no triangle
void close_packet(hy_ref::Frame& frame) {
  if (frame.beats.empty()) {
    hy_ref::Beat beat{};
    beat.no_triangle = true;
    frame.beats.push_back(beat);
  }
  for (auto& beat : frame.beats) beat.last = false;
  frame.beats.back().last = true;
}

// ============================================================================
// Frame files
// ============================================================================

// One record per line: the descriptor, every render state and every beat
bool write_frame(const std::string& path, const hy_ref::Frame& frame) {
  FILE* file = fopen(path.c_str(), "w");
  if (!file) return false;
  const hy_ref::Desc& desc = frame.desc;
  fprintf(file, "desc %u %u %d %d 0x%llx %u 0x%llx 0x%llx 0x%llx %u 0x%llx 0x%llx 0x%08x 0x%08x\n",
          desc.width, desc.height, desc.rgb10a2, desc.store_ds,
          static_cast<unsigned long long>(desc.color_base), desc.color_stride,
          static_cast<unsigned long long>(desc.ds_base),
          static_cast<unsigned long long>(desc.spill_base),
          static_cast<unsigned long long>(desc.heap_base), desc.heap_size,
          static_cast<unsigned long long>(desc.tile_hdr_base),
          static_cast<unsigned long long>(desc.group_hdr_base), desc.clear_color, desc.clear_ds);
  for (int state = 0; state < 64; state++) {
    fprintf(file, "state %d", state);
    for (uint32_t word : frame.states[state].w) fprintf(file, " 0x%08x", word);
    fprintf(file, "\n");
  }
  for (const hy_ref::Beat& beat : frame.beats) {
    fprintf(file, "beat %d %d", beat.no_triangle, beat.last);
    for (uint32_t word : beat.data) fprintf(file, " 0x%08x", word);
    fprintf(file, "\n");
  }
  return fclose(file) == 0;
}

bool read_frame(const std::string& path, hy_ref::Frame& frame) {
  FILE* file = fopen(path.c_str(), "r");
  if (!file) return false;
  frame = hy_ref::Frame{};
  char   kind[16];
  bool   good = true;
  while (good && fscanf(file, "%15s", kind) == 1) {
    if (kind[0] == '#') {
      int character;
      while ((character = fgetc(file)) != '\n' && character != EOF) {
      }
    } else if (std::string(kind) == "desc") {
      hy_ref::Desc&      desc = frame.desc;
      int                rgb10a2 = 0, store_ds = 0;
      unsigned long long color = 0, ds = 0, spill = 0, heap = 0, tile = 0, group = 0;
      good = fscanf(file, "%u %u %d %d %llx %u %llx %llx %llx %u %llx %llx %x %x", &desc.width,
                    &desc.height, &rgb10a2, &store_ds, &color, &desc.color_stride, &ds, &spill,
                    &heap, &desc.heap_size, &tile, &group, &desc.clear_color, &desc.clear_ds) == 14;
      desc.rgb10a2        = rgb10a2;
      desc.store_ds       = store_ds;
      desc.color_base     = color;
      desc.ds_base        = ds;
      desc.spill_base     = spill;
      desc.heap_base      = heap;
      desc.tile_hdr_base  = tile;
      desc.group_hdr_base = group;
    } else if (std::string(kind) == "state") {
      int state = 0;
      good = fscanf(file, "%d", &state) == 1 && state >= 0 && state < 64;
      for (int word = 0; good && word < 8; word++) good = fscanf(file, "%x", &frame.states[state].w[word]) == 1;
    } else if (std::string(kind) == "beat") {
      hy_ref::Beat beat{};
      int          no_triangle = 0, last = 0;
      good = fscanf(file, "%d %d", &no_triangle, &last) == 2;
      for (int word = 0; good && word < 8; word++) good = fscanf(file, "%x", &beat.data[word]) == 1;
      beat.no_triangle = no_triangle;
      beat.last        = last;
      frame.beats.push_back(beat);
    } else {
      good = false;
    }
  }
  fclose(file);
  return good && !frame.beats.empty();
}

// ============================================================================
// Session
// ============================================================================

Session::Session(Harness& harness)
    : harness_(harness), staged_(0x1000 / 4 + 64 * 8, 0), staged_known_(0x1000 / 4 + 64 * 8, false) {
  for (auto& lane : harness_.lanes) {
    lane.compute = [this](int lane_index, const ShaderRequest& request, uint64_t) {
      return shade(lane_index, request);
    };
  }
  harness_.memory.write_check = [this](uint32_t id, uint64_t address) { check_write(id, address); };
}

int Session::add(const hy_ref::Frame& frame) {
  if (!dump_prefix.empty()) {
    std::string path = format("%s_%zu.frame", dump_prefix.c_str(), frames.size());
    if (!write_frame(path, frame)) Log::error("harness", "cannot write " + path);
  }
  FrameCase entry;
  entry.frame    = frame;
  entry.expected = hy_ref::run_frame(build().reference, frame);

  // Upper bound of heap use: a chunk per record and per 15 entries
  std::set<uint32_t> listed;
  uint64_t           chunks = 0;
  for (const auto* lists : {&entry.expected.tile_lists, &entry.expected.group_lists}) {
    for (const auto& list : *lists) {
      chunks += (list.second.size() + 14) / 15;
      listed.insert(list.second.begin(), list.second.end());
    }
  }
  entry.heap_bound  = 64 * (chunks + listed.size());
  entry.single_pass = entry.heap_bound <= frame.desc.heap_size;
  frames.push_back(std::move(entry));
  return static_cast<int>(frames.size()) - 1;
}

void Session::prepare_memory(int index) {
  const hy_ref::Desc& desc   = frames[index].frame.desc;
  SparseMemory&       memory = harness_.memory.memory();
  for (uint64_t ty = 0; ty < tiles_y(desc); ty++) {
    for (uint64_t tx = 0; tx < tiles_x(desc); tx++) {
      uint64_t header = desc.tile_hdr_base + 8 * (256 * ty + tx);
      memory.write32(header, SENTINEL_LO);
      memory.write32(header + 4, SENTINEL_HI);
    }
  }
  for (uint64_t gy = 0; gy < (tiles_y(desc) + 3) / 4; gy++) {
    for (uint64_t gx = 0; gx < (tiles_x(desc) + 3) / 4; gx++) {
      uint64_t header = desc.group_hdr_base + 8 * (64 * gy + gx);
      memory.write32(header, SENTINEL_LO);
      memory.write32(header + 4, SENTINEL_HI);
    }
  }
  for (uint64_t y = 0; y < desc.height; y++) {
    memory.fill32(desc.color_base + y * desc.color_stride, desc.color_stride, SURFACE_MARK);
  }
  if (desc.store_ds) {
    uint64_t bytes = tiles_x(desc) * tiles_y(desc) * 16ull * build().tile_px * build().tile_px;
    memory.fill32(desc.ds_base, bytes, SURFACE_MARK);
  }
}

void Session::write_register(uint32_t address, uint32_t value) {
  size_t slot = address / 4;
  if (slot < staged_.size() && staged_known_[slot] && staged_[slot] == value) return;
  harness_.apb.write(address, value);
  if (slot < staged_.size()) {
    staged_[slot]       = value;
    staged_known_[slot] = true;
  }
}

bool Session::staged(uint32_t address, uint32_t& value) const {
  size_t slot = address / 4;
  if (slot >= staged_.size() || !staged_known_[slot]) return false;
  value = staged_[slot];
  return true;
}

void Session::stage_states(const hy_ref::StateWords* states) {
  for (uint32_t state = 0; state < 64; state++) {
    for (uint32_t word = 0; word < 8; word++) {
      write_register(reg::STATE + 32 * state + 4 * word, states[state].w[word]);
    }
  }
}

void Session::stage(int index, bool push) {
  const hy_ref::Frame& frame = frames[index].frame;
  const hy_ref::Desc&  desc  = frame.desc;
  write_register(reg::RT_SIZE, desc.width | (desc.height << 16));
  write_register(reg::FORMAT, (desc.rgb10a2 ? 1u : 0u) | (desc.store_ds ? 2u : 0u));
  write_register(reg::COLOR_BASE_LO, static_cast<uint32_t>(desc.color_base));
  write_register(reg::COLOR_BASE_HI, static_cast<uint32_t>(desc.color_base >> 32));
  write_register(reg::COLOR_STRIDE, desc.color_stride);
  write_register(reg::DS_BASE_LO, static_cast<uint32_t>(desc.ds_base));
  write_register(reg::DS_BASE_HI, static_cast<uint32_t>(desc.ds_base >> 32));
  write_register(reg::SPILL_BASE_LO, static_cast<uint32_t>(desc.spill_base));
  write_register(reg::SPILL_BASE_HI, static_cast<uint32_t>(desc.spill_base >> 32));
  write_register(reg::HEAP_BASE_LO, static_cast<uint32_t>(desc.heap_base));
  write_register(reg::HEAP_BASE_HI, static_cast<uint32_t>(desc.heap_base >> 32));
  write_register(reg::HEAP_SIZE, desc.heap_size);
  write_register(reg::TILE_HDR_LO, static_cast<uint32_t>(desc.tile_hdr_base));
  write_register(reg::TILE_HDR_HI, static_cast<uint32_t>(desc.tile_hdr_base >> 32));
  write_register(reg::GROUP_HDR_LO, static_cast<uint32_t>(desc.group_hdr_base));
  write_register(reg::GROUP_HDR_HI, static_cast<uint32_t>(desc.group_hdr_base >> 32));
  write_register(reg::CLEAR_COLOR, desc.clear_color);
  write_register(reg::CLEAR_DS, desc.clear_ds);
  stage_states(frame.states);
  if (push) harness_.apb.write(reg::FRAME_PUSH, 1, false, 80);
}

void Session::send(int index, double gap_probability) {
  harness_.stream.gap = gap_probability;
  for (const hy_ref::Beat& source : frames[index].frame.beats) {
    StreamBeat beat;
    std::copy(source.data, source.data + 8, beat.data);
    beat.no_triangle = source.no_triangle;
    beat.last        = source.last;
    beat.frame       = index;
    harness_.stream.push(beat);
  }
}

bool Session::wait_frames(uint32_t count, uint64_t limit) {
  bool polling = false;
  return harness_.run(
      [&]() {
        if (frames_done >= count) return true;
        if (!polling && harness_.apb.idle() && harness_.now() % 32 == 0) {
          polling = true;
          harness_.apb.read(reg::FRAMES_DONE, [&](uint32_t value, bool) {
            frames_done = value;
            polling     = false;
          });
        }
        return false;
      },
      limit, format("frame %u done", count));
}

// ============================================================================
// Shader hook
// ============================================================================

ShaderResponse Session::shade(int lane, const ShaderRequest& request) {
  ShaderResponse response{};
  shader_requests++;
  int index = harness_.stream.frame;
  if (index < 0 || index >= static_cast<int>(frames.size())) {
    Log::error("shader", format("lane %d request before any frame was streamed", lane));
    return response;
  }
  const hy_ref::Frame& frame = frames[index].frame;
  const hy_ref::Desc&  desc  = frame.desc;
  const SparseMemory&  memory = harness_.memory.memory();

  if (request.x >= desc.width || request.y >= desc.height) {
    Log::error("shader", format("quad (%u, %u) outside the %ux%u target", request.x, request.y,
                                desc.width, desc.height));
  }
  if (request.state_id >= 64) {
    Log::error("shader", format("state id %u out of range", request.state_id));
    return response;
  }
  if (32ull * request.rec_off + 32 > desc.heap_size) {
    Log::error("shader", format("record offset %u outside the heap", request.rec_off));
    return response;
  }

  uint64_t     record = desc.heap_base + 32ull * request.rec_off;
  hy_ref::Beat beat{};
  for (int word = 0; word < 7; word++) beat.data[word] = memory.read32(record + 4 * word);
  uint32_t seq = memory.read32(record + 28);
  if (check_coverage && ((beat.data[6] >> 24) & 0xFF) != request.state_id) {
    Log::error("shader", format("quad (%u, %u) state %u, record %u holds state %u", request.x,
                                request.y, request.state_id, request.rec_off,
                                (beat.data[6] >> 24) & 0xFF));
  }

  // Coverage must lie inside the triangle and the target
  if (check_coverage) {
    hy_ref::Triangle triangle = hy_ref::decode_triangle(beat);
    for (int pixel = 0; pixel < 4; pixel++) {
      uint32_t px = request.x + (pixel & 1);
      uint32_t py = request.y + (pixel >> 1);
      for (int sample = 0; sample < 4; sample++) {
        if (!((request.cov >> (4 * pixel + sample)) & 1)) continue;
        int64_t sx = 256 * static_cast<int64_t>(px) + 16 * hy_ref::SAMPLE_X[sample];
        int64_t sy = 256 * static_cast<int64_t>(py) + 16 * hy_ref::SAMPLE_Y[sample];
        if (px >= desc.width || py >= desc.height || !hy_ref::inside(triangle, sx, sy)) {
          Log::error("shader", format("seq %u quad (%u, %u) covers pixel (%u, %u) sample %d "
                                      "outside the triangle or target",
                                      seq, request.x, request.y, px, py, sample));
        }
      }
    }
  }

  hy_ref::ShaderOut out = hy_ref::shade(seq, request.state_id, request.x, request.y,
                                        frame.states[request.state_id]);
  for (int pixel = 0; pixel < 4; pixel++) {
    for (int channel = 0; channel < 4; channel++) response.color[pixel][channel] = out.color[pixel][channel];
    response.depth[pixel] = out.depth[pixel] & 0xFFFFFF;
  }
  response.discard = out.discard & 0xF;
  return response;
}

// Writes stay inside the surfaces, heap and header tables of a frame
void Session::check_write(uint32_t id, uint64_t address) {
  for (const FrameCase& entry : frames) {
    const hy_ref::Desc& desc = entry.frame.desc;
    if (id == 0) {
      if (address >= desc.heap_base && address < desc.heap_base + desc.heap_size) return;
      if (address >= desc.tile_hdr_base && address < desc.tile_hdr_base + 8 * 65536) {
        uint64_t index = (address - desc.tile_hdr_base) / 8;
        if (index % 256 < tiles_x(desc) && index / 256 < tiles_y(desc)) return;
      }
      if (address >= desc.group_hdr_base && address < desc.group_hdr_base + 8 * 4096) {
        uint64_t index = (address - desc.group_hdr_base) / 8;
        if (index % 64 < (tiles_x(desc) + 3) / 4 && index / 64 < (tiles_y(desc) + 3) / 4) return;
      }
    } else if (id == 2) {
      uint64_t tiled = tiles_x(desc) * tiles_y(desc) * 16ull * build().tile_px * build().tile_px;
      if (address >= desc.color_base) {
        uint64_t offset = address - desc.color_base;
        uint64_t y      = offset / desc.color_stride;
        uint64_t x      = (offset % desc.color_stride) / 4;
        if (y < desc.height && x < desc.width) return;
      }
      if (address >= desc.ds_base && address < desc.ds_base + tiled) return;
      if (address >= desc.spill_base && address < desc.spill_base + tiled) return;
    }
  }
  Log::error("axi", format("id %u writes byte 0x%llx outside its surfaces", id,
                           static_cast<unsigned long long>(address)));
}

// ============================================================================
// Lists
// ============================================================================

bool Session::header_written(uint64_t header) const {
  const SparseMemory& memory = harness_.memory.memory();
  return memory.read32(header) != SENTINEL_LO || memory.read32(header + 4) != SENTINEL_HI;
}

DecodedList Session::decode(const hy_ref::Desc& desc, uint64_t header, uint32_t max_chunks) {
  const SparseMemory& memory = harness_.memory.memory();
  DecodedList         list;
  uint32_t            head   = memory.read32(header);
  uint32_t            word   = memory.read32(header + 4);
  uint32_t            tail   = word & 0x0FFFFFFF;
  uint32_t            count  = word >> 28;
  uint32_t            chunk  = head;
  if (count == 0 || head > tail || 64ull * tail + 64 > desc.heap_size) {
    list.chain_error = true;
    return list;
  }
  for (uint32_t step = 0; step < max_chunks; step++) {
    uint64_t base  = desc.heap_base + 64ull * chunk;
    uint32_t taken = chunk == tail ? count : 15;
    for (uint32_t entry = 0; entry < taken; entry++) list.entries.push_back(memory.read32(base + 4 * entry));
    if (chunk == tail) return list;
    uint32_t link = memory.read32(base + 60);
    if (link <= chunk || link > tail) {
      list.chain_error = true;
      return list;
    }
    chunk = link;
  }
  list.chain_error = true;
  return list;
}

// ============================================================================
// Comparison
// ============================================================================

namespace {

std::string list_text(const std::vector<uint32_t>& values) {
  std::string text;
  for (size_t index = 0; index < values.size() && index < 12; index++) {
    text += format("%s%u", index ? " " : "", values[index]);
  }
  if (values.size() > 12) text += format(" ... (%zu)", values.size());
  return text;
}

}  // namespace

// Triangles over one pixel, in submission order, to start triage from
void Session::print_cover(int index, uint32_t x, uint32_t y) const {
  const hy_ref::Frame& frame = frames[index].frame;
  std::string          text;
  uint32_t             seq = 0;
  for (const auto& beat : frame.beats) {
    if (beat.no_triangle) continue;
    hy_ref::Triangle triangle = hy_ref::decode_triangle(beat);
    uint32_t         samples  = 0;
    for (int sample = 0; sample < 4; sample++) {
      int64_t sx = 256 * static_cast<int64_t>(x) + 16 * hy_ref::SAMPLE_X[sample];
      int64_t sy = 256 * static_cast<int64_t>(y) + 16 * hy_ref::SAMPLE_Y[sample];
      if (!triangle.malformed && hy_ref::inside(triangle, sx, sy)) samples |= 1u << sample;
    }
    if (samples) text += format(" %u (state %u, samples 0x%x)", seq, triangle.state_id, samples);
    seq++;
  }
  printf("  frame %d pixel (%u, %u) is covered by:%s\n", index, x, y, text.empty() ? " none" : text.c_str());
}

bool Session::check(int index) {
  const FrameCase&        entry    = frames[index];
  const hy_ref::Desc&     desc     = entry.frame.desc;
  const hy_ref::Expected& expected = entry.expected;
  const SparseMemory&     memory   = harness_.memory.memory();
  int                     before   = Log::errors();
  const int               shown    = 8;

  // Color surface
  uint64_t mismatches = 0;
  uint32_t first_x = 0, first_y = 0;
  for (uint32_t y = 0; y < desc.height; y++) {
    for (uint32_t x = 0; x < desc.width; x++) {
      uint32_t seen = memory.read32(desc.color_base + y * static_cast<uint64_t>(desc.color_stride) + 4 * x);
      uint32_t want = expected.color[static_cast<size_t>(y) * desc.width + x];
      if (seen != want && ++mismatches <= shown) {
        printf("  frame %d color (%u, %u) tile (%u, %u): 0x%08x, expected 0x%08x\n", index, x, y,
               x / build().tile_px, y / build().tile_px, seen, want);
        if (mismatches == 1) {
          first_x = x;
          first_y = y;
        }
      }
    }
  }
  if (mismatches) {
    Log::error("check", format("frame %d: %llu color pixels differ", index,
                               static_cast<unsigned long long>(mismatches)));
    print_cover(index, first_x, first_y);
  }

  // Depth-stencil surface
  if (desc.store_ds) {
    const int T          = build().tile_px;
    uint64_t  tile_words = 4ull * T * T;
    mismatches           = 0;
    if (expected.ds.size() != tiles_x(desc) * tiles_y(desc) * tile_words) {
      Log::error("check", format("frame %d: model depth-stencil has %zu words", index, expected.ds.size()));
    }
    for (size_t word = 0; word < expected.ds.size(); word++) {
      uint32_t seen = memory.read32(desc.ds_base + 4 * word);
      if (seen == expected.ds[word] || ++mismatches > shown) continue;
      uint64_t tile   = word / tile_words;
      uint64_t inner  = word % tile_words;
      uint64_t quad   = inner / 16;
      uint64_t pixel  = (inner % 16) / 4;
      uint64_t qx     = quad % (T / 2);
      uint64_t qy     = quad / (T / 2);
      uint64_t tx     = tile % tiles_x(desc);
      uint64_t ty     = tile / tiles_x(desc);
      printf("  frame %d ds tile (%llu, %llu) pixel (%llu, %llu) sample %llu: 0x%08x, expected 0x%08x\n",
             index, static_cast<unsigned long long>(tx), static_cast<unsigned long long>(ty),
             static_cast<unsigned long long>(tx * T + 2 * qx + (pixel & 1)),
             static_cast<unsigned long long>(ty * T + 2 * qy + (pixel >> 1)),
             static_cast<unsigned long long>(inner % 4), seen, expected.ds[word]);
    }
    if (mismatches) Log::error("check", format("frame %d: %llu depth-stencil words differ", index,
                                               static_cast<unsigned long long>(mismatches)));
  }

  // Tile and group lists, valid only after a single pass
  if (entry.single_pass) {
    std::vector<const hy_ref::Beat*> by_seq;
    for (const auto& beat : entry.frame.beats) {
      if (!beat.no_triangle) by_seq.push_back(&beat);
    }
    uint32_t max_chunks = desc.heap_size / 64 + 1;
    int      listed     = 0;
    for (int level = 0; level < 2; level++) {
      bool     group   = level == 1;
      uint64_t columns = group ? (tiles_x(desc) + 3) / 4 : tiles_x(desc);
      uint64_t rows    = group ? (tiles_y(desc) + 3) / 4 : tiles_y(desc);
      const auto& model = group ? expected.group_lists : expected.tile_lists;
      for (uint64_t y = 0; y < rows; y++) {
        for (uint64_t x = 0; x < columns; x++) {
          uint32_t key    = static_cast<uint32_t>(group ? 64 * y + x : 256 * y + x);
          uint64_t header = (group ? desc.group_hdr_base : desc.tile_hdr_base) + 8ull * key;
          auto     want   = model.find(key);
          bool     wanted = want != model.end() && !want->second.empty();
          bool     written = header_written(header);
          const char* kind = group ? "group" : "tile";
          if (!written) {
            if (wanted && ++listed <= shown) {
              printf("  frame %d %s (%llu, %llu): no header written, expected [%s]\n", index, kind,
                     static_cast<unsigned long long>(x), static_cast<unsigned long long>(y),
                     list_text(want->second).c_str());
            }
            continue;
          }
          DecodedList list = decode(desc, header, max_chunks);
          bool        bad  = list.chain_error;
          for (size_t position = 0; position < list.entries.size(); position++) {
            uint32_t value = list.entries[position];
            if (position && value <= list.entries[position - 1]) bad = true;
            if (32ull * value + 32 > desc.heap_size) {
              bad = true;
              list.seqs.push_back(~0u);
              continue;
            }
            uint64_t record = desc.heap_base + 32ull * value;
            uint32_t seq    = memory.read32(record + 28);
            list.seqs.push_back(seq);
            if (seq >= by_seq.size()) {
              bad = true;
              continue;
            }
            for (int word = 0; word < 7; word++) {
              if (memory.read32(record + 4 * word) != by_seq[seq]->data[word]) bad = true;
            }
          }
          std::vector<uint32_t> empty;
          const std::vector<uint32_t>& model_list = wanted ? want->second : empty;
          if (bad || list.seqs != model_list) {
            if (++listed <= shown) {
              printf("  frame %d %s (%llu, %llu): [%s]%s, expected [%s]\n", index, kind,
                     static_cast<unsigned long long>(x), static_cast<unsigned long long>(y),
                     list_text(list.seqs).c_str(),
                     list.chain_error ? " (broken chain)" : bad ? " (bad entry or record)" : "",
                     list_text(model_list).c_str());
            }
          }
        }
      }
    }
    if (listed) Log::error("check", format("frame %d: %d tile or group lists differ", index, listed));
  }
  return Log::errors() == before;
}

// ============================================================================
// Counters
// ============================================================================

void Session::read_counters(std::vector<uint64_t>& values) {
  values.assign(reg::COUNTER_COUNT, 0);
  for (int counter = 0; counter < reg::COUNTER_COUNT; counter++) {
    uint32_t address = reg::COUNTERS + 8 * counter;
    harness_.apb.read(address, [&values, counter](uint32_t value, bool) { values[counter] |= value; });
    harness_.apb.read(address + 4, [&values, counter](uint32_t value, bool) {
      values[counter] |= static_cast<uint64_t>(value) << 32;
    });
  }
  harness_.run([&]() { return harness_.apb.idle(); }, 10000, "counter reads");
}

bool Session::check_counters(const std::vector<int>& indices) {
  std::vector<uint64_t> values;
  read_counters(values);
  uint64_t want[reg::COUNTER_COUNT] = {};
  bool     late = false, coarse = false;

  // Tiles rendered and partial renders follow from the heap rule only in
  // one pass or with one tile entry per triangle. For other frames the
  // final pass visits every tile and a partial pass at most every tile.
  uint64_t open_tiles = 0, open_most = 0;
  for (int index : indices) {
    const hy_ref::Expected& expected = frames[index].expected;
    if (frames[index].single_pass || expected.passes_known) {
      want[reg::CNT_TILES] += expected.tiles_rendered;
      want[reg::CNT_PARTIALS] += expected.partial_renders;
    } else {
      uint64_t tiles = tiles_x(frames[index].frame.desc) * tiles_y(frames[index].frame.desc);
      open_tiles += tiles;
      open_most = std::max(open_most, tiles);
    }
    want[reg::CNT_TRI_RECEIVED] += expected.tri_received;
    want[reg::CNT_TRI_CULLED] += expected.tri_culled;
    want[reg::CNT_TRI_MALFORMED] += expected.tri_malformed;
    want[reg::CNT_TILE_ENTRIES] += expected.tile_entries;
    want[reg::CNT_GROUP_ENTRIES] += expected.group_entries;
    want[reg::CNT_EMPTY_ENTRIES] += expected.empty_entries;
    want[reg::CNT_QUADS_RASTER] += expected.quads_rasterized;
    want[reg::CNT_QUADS_KILLED] += expected.quads_killed;
    want[reg::CNT_QUADS_ISSUED] += expected.quads_issued;
    want[reg::CNT_QUADS_DISCARD] += expected.quads_discarded;
    want[reg::CNT_QUADS_RETIRED] += expected.quads_retired;
    late |= expected.late_states;
    coarse |= expected.coarse_states;
  }

  // Bus counts as seen by the testbench's own port models
  const AxiStats&    axi  = harness_.memory.stats();
  const CounterBase& base = counter_base;
  want[reg::CNT_AXI_READS]    = axi.read_beats - base.read_beats;
  want[reg::CNT_AXI_WRITES]   = axi.write_beats - base.write_beats;
  want[reg::CNT_SHADER_STALL] = harness_.shader_stalls - base.shader_stalls;

  struct Named {
    int         counter;
    const char* name;
    bool        exact;
  };
  bool         quads_exact = !late && !coarse;
  bool         passes_exact = open_tiles == 0;
  const Named  checked[] = {
      {reg::CNT_TRI_RECEIVED, "triangles received", true},
      {reg::CNT_TRI_CULLED, "triangles culled", true},
      {reg::CNT_TRI_MALFORMED, "triangles malformed", true},
      {reg::CNT_TILE_ENTRIES, "tile entries", true},
      {reg::CNT_GROUP_ENTRIES, "group entries", true},
      {reg::CNT_EMPTY_ENTRIES, "empty entries", true},
      {reg::CNT_COARSE, "coarse rejected blocks", !coarse},
      {reg::CNT_QUADS_RASTER, "quads rasterized", true},
      {reg::CNT_QUADS_KILLED, "quads killed early", quads_exact},
      {reg::CNT_QUADS_ISSUED, "quads issued", quads_exact},
      {reg::CNT_QUADS_DISCARD, "quads with a discarded pixel", quads_exact},
      {reg::CNT_QUADS_RETIRED, "quads retired", quads_exact},
      {reg::CNT_TILES, "tiles rendered", passes_exact},
      {reg::CNT_PARTIALS, "partial renders", passes_exact},
      {reg::CNT_AXI_READS, "AXI read beats", true},
      {reg::CNT_AXI_WRITES, "AXI write beats", true},
      {reg::CNT_SHADER_STALL, "shader request stall clocks", true},
  };
  bool good = true;
  auto fail = [&](const std::string& text) {
    good = false;
    Log::error("counter", text);
  };
  for (const Named& item : checked) {
    if (item.exact && values[item.counter] != want[item.counter]) {
      fail(format("%s %llu, expected %llu", item.name,
                  static_cast<unsigned long long>(values[item.counter]),
                  static_cast<unsigned long long>(want[item.counter])));
    }
  }

  uint64_t tiles = values[reg::CNT_TILES], partials = values[reg::CNT_PARTIALS];
  if (!passes_exact && (partials < want[reg::CNT_PARTIALS] || tiles < want[reg::CNT_TILES] + open_tiles ||
                        tiles > want[reg::CNT_TILES] + open_tiles + (partials - want[reg::CNT_PARTIALS]) * open_most)) {
    fail(format("tiles rendered %llu with %llu partial renders, outside the bounds of the passes",
                static_cast<unsigned long long>(tiles), static_cast<unsigned long long>(partials)));
  }

  // Demotion turns early kills into requests, and coarse rejection removes
  // quads before the early test, so only bounds hold then
  uint64_t killed = values[reg::CNT_QUADS_KILLED], issued = values[reg::CNT_QUADS_ISSUED];
  if (values[reg::CNT_QUADS_RETIRED] != issued) {
    fail(format("quads retired %llu, issued %llu", static_cast<unsigned long long>(values[reg::CNT_QUADS_RETIRED]),
                static_cast<unsigned long long>(issued)));
  }
  if (killed + issued > values[reg::CNT_QUADS_RASTER]) {
    fail(format("quads killed %llu and issued %llu exceed those rasterized", static_cast<unsigned long long>(killed),
                static_cast<unsigned long long>(issued)));
  }
  if (!quads_exact && !coarse &&
      (issued < want[reg::CNT_QUADS_ISSUED] || killed > want[reg::CNT_QUADS_KILLED] ||
       values[reg::CNT_QUADS_DISCARD] < want[reg::CNT_QUADS_DISCARD])) {
    fail(format("quads issued %llu, killed %llu, discarding %llu outside the bounds %llu, %llu, %llu",
                static_cast<unsigned long long>(issued), static_cast<unsigned long long>(killed),
                static_cast<unsigned long long>(values[reg::CNT_QUADS_DISCARD]),
                static_cast<unsigned long long>(want[reg::CNT_QUADS_ISSUED]),
                static_cast<unsigned long long>(want[reg::CNT_QUADS_KILLED]),
                static_cast<unsigned long long>(want[reg::CNT_QUADS_DISCARD])));
  }
  if (issued != shader_requests - base.shader_requests) {
    fail(format("quads issued %llu, the shader saw %llu requests", static_cast<unsigned long long>(issued),
                static_cast<unsigned long long>(shader_requests - base.shader_requests)));
  }

  // A frame is active at least from its first triangle to its last bus
  // transfer, and never longer than the run. Between two queued frames the
  // next one may take a few clocks to load.
  uint64_t active = values[reg::CNT_ACTIVE];
  uint64_t first  = base.first_accept ? base.first_accept : harness_.stream.first_accept;
  uint64_t span   = axi.last_progress - first;
  uint64_t slack  = 100 * indices.size();
  if (active + slack < span || active > harness_.now()) {
    fail(format("active clocks %llu, expected %llu to %llu", static_cast<unsigned long long>(active),
                static_cast<unsigned long long>(span > slack ? span - slack : 0),
                static_cast<unsigned long long>(harness_.now())));
  }

  std::string all;
  for (int counter = 0; counter < reg::COUNTER_COUNT; counter++) {
    all += format(" %llu", static_cast<unsigned long long>(values[counter]));
  }
  printf("  counters 0x100 to 0x188:%s%s%s\n", all.c_str(),
         quads_exact ? "" : " (quad counts checked against bounds)",
         passes_exact ? "" : " (tiles and partial renders checked against bounds)");
  return good;
}

}  // namespace tb
