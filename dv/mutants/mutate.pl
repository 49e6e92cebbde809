#!/usr/bin/env perl
# Mutation operators

use strict;
use warnings;

my @operators = qw(invert and-or eq-ne lt-le plus-minus const-plus-one flip-bit drop-term
  swap-arms);
my @fallback = qw(stuck-0 stuck-1);

my $paren;
$paren = qr/\((?:[^()]++|(??{$paren}))*\)/;
my $operand = qr/[!~]?(?:\d*'\w+|[\w#]+(?:'?$paren)?|$paren)(?:\[[^\[\]]*\]|\.\w+)*/;
my $lvalue  = qr/(?:\w+(?:\[[^\[\]]*\]|\.\w+)*|\{[^{}]*\})/;
my $control_name =
  qr/(?:^|_)(?:valid|ready|fire|state|busy|pending|live|stall|grant|hit|found|full|empty|done|wait|en|enable|load|go|start|ack|pop|push|retire|accept|clear|irq)(?:_|$)/;
my $declaration =
  qr/^\s*(?:logic|bit|int|integer|localparam|parameter|typedef|wire|reg|genvar|input|output|inout|function|task|automatic|\w+_t)\b/;

# Return the index of the paren that closes depth, or -1 and the depth left
sub close_at {
  my ($code, $from, $depth) = @_;
  for my $i ($from .. length($code) - 1) {
    my $c = substr($code, $i, 1);
    $depth++ if $c eq '(';
    $depth-- if $c eq ')';
    return ($i, 0) if $depth == 0;
  }
  return (-1, $depth);
}

sub is_boolean {
  my ($s) = @_;
  return $s !~ /\?/ && $s =~ /&&|\|\||==|!=|\s[<>]=?\s|^[!|&]/;
}

# Find the mutable spans of one line: [start, end, whole, kind, enum]
my %state = (cont => '', depth => 0, class => '');
my %enum;

sub spans {
  my ($code) = @_;
  my @spans;
  my $class = 'data';
  my $pos   = 0;
  $code =~ /^\s*/;
  my $first = $+[0];

  # Continue a condition or assignment from the lines above
  if ($state{cont} eq 'cond') {
    my ($close, $depth) = close_at($code, $first, $state{depth});
    if ($close < 0) {
      $state{depth} = $depth;
      return ('control', [$first, length($code), 0, 'part']);
    }
    $state{cont} = '';
    return ('control', [$first, $close, 0, 'part']);
  }
  if ($state{cont} eq 'rhs') {
    my $end = index($code, ';');
    $state{cont} = '' if $end >= 0;
    $end = length($code) if $end < 0;
    return ($state{class}, [$first, $end, 0, 'part']);
  }
  return () if $code =~ $declaration;

  # Strip else, loop headers and case labels
  if ($code =~ /^\s*(?:end\s+)?(?:else\s+)?if\s*\(/g) {
    my $open = pos($code);
    my ($close, $depth) = close_at($code, $open, 1);
    $class = 'control';
    if ($close < 0) {
      @state{qw(cont depth)} = ('cond', $depth);
      return ($class, [$open, length($code), 0, 'part']);
    }
    push @spans, [$open, $close, 1, 'cond'] unless substr($code, $open, $close - $open) =~ /^!?rst_ni$/;
    $pos = $close + 1;
  } elsif ($code =~ /^\s*(?:end\s+)?else\b/g) {
    $pos = pos($code);
  } elsif ($code =~ /^\s*for\s*$paren/g) {
    $pos = pos($code);
  }
  my $rest = substr($code, $pos);
  if ($rest =~ /^(\s*(?:[\w']+(?:\s*,\s*[\w']+)*|default)\s*:(?!:)\s*)/) {
    $pos += length($1);
    $rest = substr($code, $pos);
  }

  # Take the right-hand side of an assignment or return
  my $lhs = '';
  if ($rest =~ /^(\s*(?:assign\s+)?($lvalue)\s*(?:<=|=|\|=|&=|\+=|-=)\s*)/) {
    $lhs = $2;
    $pos += length($1);
  } elsif ($rest =~ /^(\s*return\s+)/) {
    $pos += length($1);
  } else {
    return @spans ? ($class, @spans) : ();
  }
  my $end = index($code, ';', $pos);
  if ($end < 0) {
    $end = length($code);
    $state{cont} = 'rhs';
  }
  my $rhs = substr($code, $pos, $end - $pos);
  (my $name = $lhs) =~ s/\[[^\[\]]*\]//g;
  $class = 'control' if $name =~ /(\w+)\W*$/ && $1 =~ $control_name;
  $class = 'control' if is_boolean($rhs);
  $state{class} = $class;
  push @spans, [$pos, $end, $state{cont} eq '', 'rhs', $name =~ /(\w+)\W*$/ && $enum{$1}];
  return ($class, @spans);
}

# Apply one operator to one span, or return undef
my %swap = (
  '&&'   => '||',   '||'   => '&&',   '=='  => '!=',  '!='  => '==',
  '<'    => '<=',   '<='   => '<',    '>'   => '>=',  '>='  => '>',
  '+'    => '-',    '-'    => '+',
  "1'b0" => "1'b1", "1'b1" => "1'b0", "'0"  => "'1",  "'1"  => "'0"
);
my %token = (
  'and-or'         => qr/(&&|\|\|)/,
  'eq-ne'          => qr/ (==|!=) /,
  'lt-le'          => qr/ (<=|>=|<|>) /,
  'plus-minus'     => qr/ ([+-]) /,
  'const-plus-one' => qr/(?<![\w'.:\$#])(\d+)(?![\w'.:])/,
  'flip-bit'       => qr/(1'b[01]|(?<![\w'])'[01](?!\w))/
);

sub mutate {
  my ($operator, $s, $whole, $kind, $class, $enum) = @_;
  my $t = $s;

  # Hide width casts, so a fault never lands in a width
  (my $mask = $s) =~ s/($paren)(?=')/'#' x length($1)/ge;

  if (my $pattern = $token{$operator}) {
    return undef unless $mask =~ $pattern;
    my $new = $operator eq 'const-plus-one' ? $1 + 1 : $swap{$1};
    substr($t, $-[1], $+[1] - $-[1]) = $new;
  } elsif ($operator eq 'invert') {
    return undef unless $whole && $class eq 'control' && ($kind eq 'cond' || is_boolean($s));
    $t = "!($s)";
  } elsif ($operator =~ /^stuck-([01])$/) {
    return undef if !$whole || $enum || $s =~ /^\s*(?:\d*'\w+|\d+)\s*$/;
    $t = $kind eq 'cond' ? "1'b$1" : "'$1";
  } elsif ($operator eq 'drop-term') {
    my @hits;
    while ($mask =~ /\s(?:&&|\|\||&|\|)\s$operand(?=\s*(?:\)|$))/g) {
      push @hits, [$-[0], $+[0]];
    }
    return undef unless @hits;
    substr($t, $hits[-1][0], $hits[-1][1] - $hits[-1][0]) = '';
  } elsif ($operator eq 'swap-arms') {
    return undef unless $mask =~ /\?\s($operand)\s:\s($operand)(?=\s*(?:\)|$))/;
    my @arm = ([$-[1], $+[1]], [$-[2], $+[2]]);
    my ($first, $second) = map { substr($s, $_->[0], $_->[1] - $_->[0]) } @arm;
    substr($t, $arm[1][0], $arm[1][1] - $arm[1][0]) = $first;
    substr($t, $arm[0][0], $arm[0][1] - $arm[0][0]) = $second;
  }
  return $t eq $s ? undef : $t;
}

# Mutate a whole line with one operator, or return undef
sub mutate_line {
  my ($operator, $text, $class, @spans) = @_;
  for my $span (@spans) {
    my ($start, $end, $whole, $kind, $enum) = @$span;
    my $t = mutate($operator, substr($text, $start, $end - $start), $whole, $kind, $class, $enum);
    next unless defined $t;
    my $line = $text;
    substr($line, $start, $end - $start) = $t;
    return $line;
  }
  return undef;
}

# Walk one file and call back for every line with spans
sub walk {
  my ($file, $callback) = @_;
  my ($header, $macro, $comment) = (0, 0, 0);
  %state = (cont => '', depth => 0, class => '');

  # Collect enum-typed names, which a stuck-at cannot assign
  %enum = ();
  for my $source ('rtl/pkg/plc_pkg.sv', $file) {
    open my $fh, '<', $source or die "mutate: cannot read $source\n";
    while (<$fh>) {
      next unless /^\s*\w+_e\s+(?:\[[^\]]*\]\s*)*([\w\s,]+);/;
      $enum{$_} = 1 for split /[\s,]+/, $1;
    }
    close $fh;
  }

  open my $fh, '<', $file or die "mutate: cannot read $file\n";
  while (my $text = <$fh>) {
    chomp $text;
    (my $code = $text) =~ s{//.*}{};
    if ($comment) {
      $comment = 0 if $code =~ m{\*/};
      next;
    }
    if ($code =~ m{/\*}) {
      $comment = 1 if $code !~ m{\*/};
      next;
    }
    $header = 1 if $code =~ /^\s*module\b/;
    if ($header) {
      $header = 0 if $code =~ /^\s*\)\s*;/;
      next;
    }
    if ($macro > 0 || $code =~ /^\s*`/) {
      $macro += () = $code =~ /\(/g;
      $macro -= () = $code =~ /\)/g;
      $macro = 0 if $macro < 0;
      next;
    }
    next if $code =~ /^\s*$/;
    my ($class, @spans) = spans($code);
    $callback->($., $text, $class, @spans) if @spans;
  }
  close $fh;
}

my $mode = shift @ARGV // '';
if ($mode eq 'scan') {

  # List lines that some operator changes
  for my $file (@ARGV) {
    walk($file, sub {
      my ($number, $text, $class, @spans) = @_;
      return unless grep { defined mutate_line($_, $text, $class, @spans) } @operators, @fallback;
      print join("\t", $class, $file, $number, $text), "\n";
    });
  }
} elsif ($mode eq 'apply') {

  # Take the row's turn among the operators that change the line, else a stuck-at
  my ($file, $line, $row) = @ARGV;
  my $found = 0;
  walk($file, sub {
    my ($number, $text, $class, @spans) = @_;
    return unless $number == $line;
    my @fits = grep { defined mutate_line($_, $text, $class, @spans) } @operators;
    @fits = grep { defined mutate_line($_, $text, $class, @spans) } @fallback unless @fits;
    return unless @fits;
    my $operator = $fits[($row - 1) % @fits];
    print join("\t", $operator, $text, mutate_line($operator, $text, $class, @spans)), "\n";
    $found = 1;
  });
  die "mutate: no operator changes $file line $line\n" unless $found;
} else {
  die "usage: mutate.pl scan FILE... | apply FILE LINE ROW\n";
}
