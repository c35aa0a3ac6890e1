# ============================================================================
# check_cases.py : descriptor field checks, one case each
# ============================================================================

import dataclasses

from engine_model import (ERR_CLASS, ERR_FLAGS, ERR_GENERATION, ERR_NONE, ERR_OPCODE, ERR_ROW,
                          ERR_RING_READ, FLAG_COMMIT, FLAG_FAMILY, FLAG_NEW_ROW, FLAG_ROW_UNLINK,
                          OP_ADD, OP_DELETE, OP_INSERT, OP_NOP, OP_REBUILD, OP_SWAP, OP_UNLINK,
                          ROW_NONE, Descriptor)

ROW_HIGH = 0xFFFE


@dataclasses.dataclass
class Case:
    setup: list
    probe: list
    error: int
    ring_errors: tuple = ()


# ==========================================================================
# Descriptors that pass every check but the one under test
# ==========================================================================

def plain(opcode, workload, flags=0, row=ROW_NONE, head=ROW_NONE):
    """One descriptor of the opcode with its setup, valid apart from the fields given."""
    if opcode == OP_ADD:
        return [], workload.add(0, row=row, flags=flags, head=head, nocase=False)
    if opcode == OP_UNLINK:
        added = workload.add(0, nocase=False)
        return [added], Descriptor(OP_UNLINK, flags, 0, added.record, row, head, 0, added.suffix)
    if opcode in (OP_INSERT, OP_SWAP):
        return [Descriptor(OP_REBUILD, 0, 0)], Descriptor(opcode, flags, 0, 0, row, head)
    return [], Descriptor(opcode, flags, 0, 0, row, head)


def chained(workload, row=None, head=ROW_NONE):
    """A row unlink of an extension row that the setup links behind a home row."""
    linked = workload.add(0, row=workload.free_rows.pop(), flags=FLAG_NEW_ROW, nocase=False)
    row = linked.row if row is None else row
    return [linked], Descriptor(OP_UNLINK, FLAG_ROW_UNLINK, 0, 0, row, head, 0, linked.suffix)


def single(error, setup_probe, ring_errors=()):
    setup, probe = setup_probe
    return Case(setup, [probe], error, ring_errors)


def new_row_add(workload, row=None, head=ROW_NONE):
    row = workload.free_rows.pop() if row is None else row
    return [], workload.add(0, row=row, flags=FLAG_NEW_ROW, head=head, nocase=False)


def row_taken(workload, head_agrees=True):
    """A new row ADD on the row that the setup linked in front of the same home row."""
    linked = workload.add(0, row=workload.free_rows.pop(), flags=FLAG_NEW_ROW, nocase=False)
    head = linked.row if head_agrees else ROW_NONE
    return [linked], workload.add(0, linked.suffix, False, linked.row, FLAG_NEW_ROW, head)


def row_freed(workload):
    """A row linked, unlinked and linked again."""
    linked = workload.add(0, row=workload.free_rows.pop(), flags=FLAG_NEW_ROW, nocase=False)
    unlink = Descriptor(OP_UNLINK, FLAG_ROW_UNLINK, 0, 0, linked.row, ROW_NONE, 0, linked.suffix)
    again = workload.add(0, linked.suffix, False, linked.row, FLAG_NEW_ROW, ROW_NONE)
    return [linked, unlink], again


def row_never_linked(workload):
    added = workload.add(0, nocase=False)
    return [added], Descriptor(OP_UNLINK, FLAG_ROW_UNLINK, 0, 0, workload.free_rows.pop(),
                               ROW_NONE, 0, added.suffix)


def behind_last_row(workload):
    """A new row linked in front of the build's last extension row."""
    last = workload.build.extension_rows - 1
    workload.free_rows.remove(last)
    linked = workload.add(0, row=last, flags=FLAG_NEW_ROW, nocase=False)
    return [linked], workload.add(0, linked.suffix, False, workload.free_rows.pop(), FLAG_NEW_ROW,
                                  last)


# ==========================================================================
# Cases by name
# ==========================================================================

def cases():
    table = {}

    # Flag bits 4 to 7 on opcodes that take none of them
    for bit, opcode in zip(range(4, 8), (OP_NOP, OP_ADD, OP_DELETE, OP_UNLINK)):
        table[f"flag_bit_{bit}"] = lambda w, b=bit, o=opcode: single(
            ERR_FLAGS, plain(o, w, flags=1 << b))

    # New row, row unlink and family B outside their opcode
    names = {OP_NOP: "nop", OP_ADD: "add", OP_DELETE: "delete", OP_UNLINK: "unlink",
             OP_REBUILD: "rebuild", OP_INSERT: "insert", OP_SWAP: "swap"}
    for opcode, name in names.items():
        if opcode != OP_REBUILD:
            table[f"family_on_{name}"] = lambda w, o=opcode: single(
                ERR_FLAGS, plain(o, w, flags=FLAG_FAMILY))
        if opcode != OP_ADD:
            table[f"new_row_on_{name}"] = lambda w, o=opcode: single(
                ERR_FLAGS, plain(o, w, flags=FLAG_NEW_ROW, row=3))
        if opcode != OP_UNLINK:
            table[f"row_unlink_on_{name}"] = lambda w, o=opcode: single(
                ERR_FLAGS, plain(o, w, flags=FLAG_ROW_UNLINK, row=3))
    table["new_row_home_row"] = lambda w: single(ERR_FLAGS, new_row_add(w, row=ROW_NONE))
    table["row_unlink_home_row"] = lambda w: single(ERR_FLAGS, chained(w, row=ROW_NONE))

    # Rows at and above the build's extension rows
    for place, value in (("at_limit", None), ("above", ROW_HIGH)):
        def number(w, v=value):
            return w.build.extension_rows if v is None else v
        table[f"add_row_{place}"] = lambda w, n=number: single(
            ERR_ROW, plain(OP_ADD, w, row=n(w)))
        table[f"add_new_row_{place}"] = lambda w, n=number: single(
            ERR_ROW, new_row_add(w, row=n(w)))
        table[f"unlink_row_{place}"] = lambda w, n=number: single(
            ERR_ROW, plain(OP_UNLINK, w, row=n(w)))
        table[f"row_unlink_row_{place}"] = lambda w, n=number: single(
            ERR_ROW, chained(w, row=n(w)))
        table[f"add_new_row_head_{place}"] = lambda w, n=number: single(
            ERR_ROW, new_row_add(w, head=n(w)))
        table[f"row_unlink_head_{place}"] = lambda w, n=number: single(
            ERR_ROW, chained(w, head=n(w)))

    # The last extension row passes as row and as expected head
    table["add_new_row_last"] = lambda w: single(
        ERR_NONE, new_row_add(w, row=w.build.extension_rows - 1))
    table["add_new_row_head_last"] = lambda w: single(ERR_NONE, behind_last_row(w))

    # Family B is a flag of REBUILD
    table["rebuild_family_b"] = lambda w: single(ERR_NONE, plain(OP_REBUILD, w, flags=FLAG_FAMILY))

    # Extension rows in use
    table["add_new_row_in_use"] = lambda w: single(ERR_ROW, row_taken(w))
    table["row_unlink_free_row"] = lambda w: single(ERR_ROW, row_never_linked(w))
    table["row_unlink_frees_row"] = lambda w: single(ERR_NONE, row_freed(w))
    table["order_row_in_use_before_head"] = lambda w: single(ERR_ROW, row_taken(w, False))

    # Fields that an opcode does not use are ignored
    table["add_head_unused"] = lambda w: single(ERR_NONE, plain(OP_ADD, w, head=ROW_HIGH))
    table["unlink_head_unused"] = lambda w: single(
        ERR_NONE, plain(OP_UNLINK, w, head=w.build.extension_rows))
    table["nop_fields_unused"] = lambda w: single(
        ERR_NONE, ([], Descriptor(OP_NOP, 0, 0xFF, 0, ROW_HIGH, ROW_HIGH)))
    table["delete_fields_unused"] = lambda w: single(
        ERR_NONE, ([], Descriptor(OP_DELETE, 0, 0xFF, 9, ROW_HIGH, ROW_HIGH)))

    # Several faults in one descriptor report the first in order
    table["order_ring_read_before_flags"] = lambda w: single(
        ERR_RING_READ, plain(OP_NOP, w, flags=0x10), ring_errors=(0,))
    table["order_opcode_before_flags"] = lambda w: single(
        ERR_OPCODE, ([], Descriptor(7, 0xF0)))
    table["order_flags_before_generation"] = lambda w: single(
        ERR_FLAGS, ([], Descriptor(OP_NOP, FLAG_COMMIT | 0x20, generation=0)))
    table["order_flags_before_class"] = lambda w: single(
        ERR_FLAGS, ([], Descriptor(OP_SWAP, FLAG_NEW_ROW, w.build.classes, 0, 3)))
    table["order_flags_before_row"] = lambda w: single(
        ERR_FLAGS, plain(OP_ADD, w, flags=FLAG_ROW_UNLINK, row=ROW_HIGH))
    table["order_flags_before_rebuild"] = lambda w: single(
        ERR_FLAGS, ([], Descriptor(OP_INSERT, FLAG_NEW_ROW, 0, 0, 3)))
    table["order_family_before_class"] = lambda w: single(
        ERR_FLAGS, ([], Descriptor(OP_SWAP, FLAG_FAMILY, w.build.classes)))
    table["order_generation_before_row"] = lambda w: single(
        ERR_GENERATION, ([], dataclasses.replace(plain(OP_ADD, w, row=ROW_HIGH)[1],
                                                 flags=FLAG_COMMIT, generation=0)))
    table["order_class_before_row"] = lambda w: single(
        ERR_CLASS, ([], Descriptor(OP_ADD, 0, w.build.classes, 5, ROW_HIGH)))
    table["order_row_before_head"] = lambda w: single(
        ERR_ROW, new_row_add(w, row=w.build.extension_rows, head=3))
    table["order_row_before_not_found"] = lambda w: single(
        ERR_ROW, ([], Descriptor(OP_UNLINK, 0, 0, 0xBEEF, ROW_HIGH)))
    return table


CASES = cases()
