# =============================================================================
# link.py  Credited channels and link handshakes of a partner
# =============================================================================

import random
from collections import deque

from .flits import LINK_CREDITS, LINK_CREDITS_MAX

STOP, ACTIVATE, RUN, DEACTIVATE = range(4)
STATE_NAMES = ("STOP", "ACTIVATE", "RUN", "DEACTIVATE")


def link_state(req, ack):
    return {(0, 0): STOP, (1, 0): ACTIVATE, (1, 1): RUN, (0, 1): DEACTIVATE}[(req, ack)]


class Backpressure:
    """Random stall knobs of one partner; zero is no backpressure."""

    def __init__(self, rng=None, send_stall=0.0, credit_stall=0.0, credit_limit=LINK_CREDITS_MAX):
        self.rng = rng or random.Random(0)
        self.send_stall = send_stall
        self.credit_stall = credit_stall
        self.credit_limit = credit_limit

    def stall_send(self):
        return self.send_stall and self.rng.random() < self.send_stall

    def stall_credit(self):
        return self.credit_stall and self.rng.random() < self.credit_stall


# -----------------------------------------------------------------------------
# Partner transmit channel (flits into the home node)
# -----------------------------------------------------------------------------

class TxChannel:
    def __init__(self, name, flit_cls, errors, bp):
        self.name = name
        self.flit_cls = flit_cls
        self.errors = errors
        self.bp = bp
        self.credits = 0
        self.queue = deque()
        self.sent = 0
        self.force_no_credit = 0

    def reset(self):
        self.credits = 0
        self.queue.clear()
        self.force_no_credit = 0

    def push(self, flit, cycle):
        self.queue.append((cycle + 1, flit))

    def push_front(self, flit, cycle):
        self.queue.appendleft((cycle + 1, flit))

    def credit_in(self, state):
        if state == STOP:
            self.errors.error(f"{self.name}: credit granted while the link is in STOP")
            return
        self.credits += 1
        if self.credits > LINK_CREDITS:
            self.errors.error(f"{self.name}: {self.credits} credits held, more than the {LINK_CREDITS} granted per channel")

    def pick(self, cycle, state):
        """The flit to send this cycle, or None."""
        if state == DEACTIVATE:
            if self.credits:
                self.credits -= 1
                return self.flit_cls(opcode=0)
            return None
        if self.force_no_credit and state == RUN and not self.credits and self.queue and self.queue[0][0] <= cycle:
            # Send one flit with no credit held, to check it is dropped
            self.force_no_credit -= 1
            return self.queue.popleft()[1]
        if state != RUN or not self.credits or not self.queue:
            return None
        if self.queue[0][0] > cycle or self.bp.stall_send():
            return None
        self.credits -= 1
        self.sent += 1
        return self.queue.popleft()[1]


# -----------------------------------------------------------------------------
# Partner receive channel (flits from the home node)
# -----------------------------------------------------------------------------

class RxChannel:
    def __init__(self, name, errors, bp, least=0):
        self.name = name
        self.errors = errors
        self.bp = bp
        self.least = least
        self.granted = 0
        self.received = 0
        self.hold = False
        self.extra = 0
        self.short_reported = False

    def reset(self):
        self.granted = 0

    def flit_in(self, state, is_return):
        if state in (STOP, ACTIVATE):
            self.errors.error(f"{self.name}: flit received while the link is {STATE_NAMES[state]}")
        if not self.granted:
            self.errors.error(f"{self.name}: flit sent without a credit")
            return
        self.granted -= 1
        if not is_return:
            self.received += 1

    def grant(self, state):
        if state == RUN and self.bp.credit_limit < self.least and not self.short_reported:
            self.short_reported = True
            self.errors.error(f"{self.name}: credit limit {self.bp.credit_limit}, below the {self.least} credits "
                              f"an RN port must grant (interface specification section 4.1)")
        if state != RUN or self.granted >= self.bp.credit_limit:
            return 0
        if self.hold and not self.extra:
            return 0
        if self.bp.stall_credit():
            return 0
        if self.hold:
            self.extra -= 1
        self.granted += 1
        return 1

    def grant_while_held(self, count):
        """Let count more credits through while the channel is held."""
        self.extra += count


# -----------------------------------------------------------------------------
# One port: transmit link, receive link and their channels
# -----------------------------------------------------------------------------

class LinkPort:
    """Partner side of one port. tx channels flow into the home node."""

    def __init__(self, name, tx_channels, rx_channels, errors, bp, least=None):
        self.name = name
        self.errors = errors
        self.bp = bp
        least = least or {}
        self.tx = {key: TxChannel(f"{name}.{key}", cls, errors, bp) for key, cls in tx_channels.items()}
        self.rx = {key: RxChannel(f"{name}.{key}", errors, bp, least.get(key, 0)) for key in rx_channels}
        self.want_active = True
        self.tx_req = 0
        self.rx_ack = 0
        self.tx_state = STOP
        self.rx_state = STOP
        self.ack_delay = 0
        self.ack_wait = 0
        self.activate_cycles = 0
        self.returned_cycles = 0
        self.deactivations = 0
        self.activations = 0
        # Cleared while the home node is quiesced and may leave an activation unanswered
        self.ack_expected = True

    def abort(self):
        self.activate_cycles = 0
        self.returned_cycles = 0
        for channel in self.tx.values():
            channel.reset()
        for channel in self.rx.values():
            channel.reset()
        self.tx_req = 0
        self.rx_ack = 0
        self.tx_state = STOP
        self.rx_state = STOP

    def send(self, key, flit, cycle):
        self.tx[key].push(flit, cycle)

    def tx_idle(self):
        return all(not channel.queue for channel in self.tx.values())

    def tx_link_down(self):
        return self.tx_state == STOP and not self.tx_req

    def update_links(self, hn_ack, hn_req):
        """Advance both handshakes from the home node's outputs of this cycle."""
        before = self.tx_state
        self.tx_state = link_state(self.tx_req, hn_ack)
        if self.tx_state == ACTIVATE:
            self.activate_cycles += 1
            if self.activate_cycles == 6 and self.ack_expected:
                self.errors.error(f"{self.name}: receive link not acknowledged within 4 cycles of its request")
        elif self.tx_state == RUN and before != RUN:
            self.activate_cycles = 0
            self.activations += 1
        if self.tx_state == DEACTIVATE:
            if not any(ch.credits for ch in self.tx.values()):
                self.returned_cycles += 1
                if self.returned_cycles == 12:
                    self.errors.error(f"{self.name}: acknowledge still high 12 cycles after every credit came back")
        elif before == DEACTIVATE and self.tx_state == STOP:
            self.returned_cycles = 0
            self.deactivations += 1
            held = {key: ch.credits for key, ch in self.tx.items() if ch.credits}
            if held:
                self.errors.error(f"{self.name}: acknowledge lowered while credits {held} were not returned")
        if self.tx_state == STOP and self.want_active:
            self.tx_req = 1
        elif self.tx_state == RUN and not self.want_active:
            self.tx_req = 0

        self.rx_state = link_state(hn_req, self.rx_ack)
        if self.rx_state == ACTIVATE:
            if self.ack_wait >= self.ack_delay:
                self.rx_ack = 1
                self.ack_wait = 0
            else:
                self.ack_wait += 1
        elif self.rx_state == DEACTIVATE:
            if not any(ch.granted for ch in self.rx.values()):
                self.rx_ack = 0
