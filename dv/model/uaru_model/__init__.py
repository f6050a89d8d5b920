"""Reference model of the Uaru-LPM lookup engine, written from the interface specification."""

from . import consts, secded
from .codec import (
    Command,
    Completion,
    Key,
    Result,
    ecmp_group,
    ecmp_group_entry,
    ecmp_group_raw,
    ecmp_member,
    flow_hash,
    malformed,
    mem_inject,
    mem_read,
    mem_write,
    next_hop_entry,
    nh_write,
    profile_word,
    route_add,
    route_del,
    route_mod,
    route_raw,
    route_result,
    sync,
    unbuilt,
)
from .model import Expectation, ModelError, UaruModel, prefix_from_top, prefix_top
