// free-block tags: a size field (1..64, or 0 for a block over 64 words) and a value
// field (a link, or the size of a large block); the free mark sits above the word.
// Each including module gets its own copy, so there is no include guard, and defines
// BurstSlots.
localparam ptr_t NullLink = '1;
localparam logic [SizeWidth-1:0] LargeMark = '0;

typedef struct packed {
  logic rd;
  ptr_t addr;
  logic [SizeWidth-1:0] size;
  ptr_t value;
} alloc_slot_t;

typedef alloc_slot_t [BurstSlots-1:0] alloc_burst_t;

function automatic alloc_slot_t tag_write(input ptr_t addr, input logic [SizeWidth-1:0] size,
                                          input ptr_t value);
  alloc_slot_t slot;
  slot.rd = 1'b0;
  slot.addr = addr;
  slot.size = size;
  slot.value = value;
  return slot;
endfunction

function automatic alloc_slot_t tag_read(input ptr_t addr);
  alloc_slot_t slot;
  slot = '0;
  slot.rd = 1'b1;
  slot.addr = addr;
  return slot;
endfunction

function automatic logic [SizeWidth-1:0] size_field(input ptr_t size);
  return (size > ptr_t'(MaxBlock)) ? LargeMark : SizeWidth'(size);
endfunction

// memory of each allocator and the bit of its free mark
function automatic mem_id_t mem_id(input int unsigned alloc);
  return (alloc == AllocMember) ? MemMember : mem_id_t'(alloc + 1);
endfunction

function automatic int unsigned mem_width(input int unsigned alloc);
  if (alloc == AllocRoot) return RootWordWidth;
  if (alloc < AllocCompactBase) return WideWordWidth;
  if (alloc < AllocResult) return CompactWordWidth;
  if (alloc == AllocResult) return ResultWordWidth;
  return MemberWordWidth;
endfunction

// links of a block of a size list: next in its first word, previous in its last
function automatic alloc_slot_t next_write(input ptr_t block, input ptr_t size, input ptr_t link);
  return tag_write(block, size_field(size), link);
endfunction

function automatic alloc_slot_t prev_write(input ptr_t block, input ptr_t size, input ptr_t link);
  return tag_write(block + size - 1'b1, SizeWidth'(size), link);
endfunction

// a block put in front of a list's head; on a size list the old head's previous link is the
// only word outside the block that changes. The large list has no previous links
function automatic void push_writes(input ptr_t block, input ptr_t size, input logic old_valid,
                                    input ptr_t old, output alloc_burst_t slots,
                                    output logic [2:0] count);
  ptr_t next;
  next = old_valid ? old : NullLink;
  slots = '0;
  if (size > ptr_t'(MaxBlock)) begin
    slots[0] = tag_write(block, LargeMark, size);
    slots[1] = tag_write(block + 1'b1, LargeMark, next);
    slots[2] = tag_write(block + size - 1'b1, LargeMark, size);
    count = 3'd3;
  end else begin
    slots[0] = tag_write(block, SizeWidth'(size), next);
    slots[1] = tag_write(block + size - 1'b1, SizeWidth'(size), NullLink);
    slots[2] = prev_write(old, size, block);
    count = old_valid ? 3'd3 : 3'd2;
  end
endfunction


// how an allocation was served, so that an abort can undo it exactly and without reads;
// only the modules that record or undo allocations use these
/* verilator lint_off UNUSEDPARAM */
localparam logic [1:0] SourceOwn = 2'd0;
localparam logic [1:0] SourceBump = 2'd1;
localparam logic [1:0] SourceLarger = 2'd2;
localparam logic [1:0] RestNone = 2'd0;
localparam logic [1:0] RestFragment = 2'd1;
localparam logic [1:0] RestPush = 2'd2;
localparam logic [1:0] RestReplace = 2'd3;
/* verilator lint_on UNUSEDPARAM */

typedef struct packed {
  alloc_id_t  mem;
  logic [1:0] source;
  ptr_t       addr;
  size_t      size;
  logic       lead;
  logic       high;
  ptr_t       whole;
  logic [1:0] rest;
} alloc_record_t;
